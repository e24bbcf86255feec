// ita_unit_ing: synthesis and timing top of the ingress aggregator alone, in the Edge-switch
// configuration (make synth-unit UNIT=ing) or in Lab-min (make pnr).
//
// Function: instantiates ita_ing with CFG = CFG_EDGE; every port of the unit is a port of
// this module, unchanged, so that the unit SDC puts its input and output delays on the
// unit's own ports, each against the clock of its domain. No logic of its own.
// Latency and handshakes: those of ita_ing.
module ita_unit_ing
  import ita_cfg_pkg::*;
  import ita_pkg::*;
#(
    // LAB = 1: CFG = CFG_LAB instead (make pnr); set by the flow settings
    parameter  bit   LAB = 1'b0,
    localparam cfg_t CFG = LAB ? CFG_LAB : CFG_EDGE
) (
    // Core clock domain
    input  logic                                 i_core_clk,
    input  logic                                 i_core_rst_n,
    // MAC ingress streams (i_rx_clk[p])
    input  logic          [CFG.NPORTS-1:0]       i_rx_clk,
    input  logic          [CFG.NPORTS-1:0]       i_rx_rst_n,
    input  logic          [CFG.NPORTS-1:0]       i_rx_tvalid,
    input  logic          [CFG.NPORTS-1:0][63:0] i_rx_tdata,
    input  logic          [CFG.NPORTS-1:0][ 7:0] i_rx_tkeep,
    input  logic          [CFG.NPORTS-1:0]       i_rx_tlast,
    input  logic          [CFG.NPORTS-1:0]       i_rx_tuser,
    // CPU inject stream (i_ctrl_clk)
    input  logic                                 i_ctrl_clk,
    input  logic                                 i_ctrl_rst_n,
    input  logic                                 i_inj_tvalid,
    output logic                                 o_inj_tready,
    input  logic          [          63:0]       i_inj_tdata,
    input  logic          [           7:0]       i_inj_tkeep,
    input  logic                                 i_inj_tlast,
    // Configuration and status (core clock)
    input  logic          [CFG.NPORTS-1:0]       i_rx_enable,
    input  len_t          [CFG.NPORTS-1:0]       i_max_len,
    input  logic                                 i_init_done,
    input  ts_t                                  i_ts,
    // Table-access bus
    input  ta_req_t                              i_ta_req,
    output ta_rsp_t                              o_ta_rsp,
    // Core bus towards the parser
    output logic                                 o_core_vld,
    input  logic                                 i_core_rdy,
    output logic          [CFG.CORE_W-1:0]       o_core_data,
    output core_ctl_t                            o_core_ctl,
    // Packet-trace tap
    output trc_tap_t                             o_trc,
    // Events and interrupt pulse
    output cnt_evt_t                             o_evt_rx,
    output cnt_bulk_evt_t                        o_evt_drop_ing,
    output logic                                 o_irq_drop
);

  ita_ing #(
      .CFG(CFG)
  ) u_ing (
      .i_core_clk    (i_core_clk),
      .i_core_rst_n  (i_core_rst_n),
      .i_rx_clk      (i_rx_clk),
      .i_rx_rst_n    (i_rx_rst_n),
      .i_rx_tvalid   (i_rx_tvalid),
      .i_rx_tdata    (i_rx_tdata),
      .i_rx_tkeep    (i_rx_tkeep),
      .i_rx_tlast    (i_rx_tlast),
      .i_rx_tuser    (i_rx_tuser),
      .i_ctrl_clk    (i_ctrl_clk),
      .i_ctrl_rst_n  (i_ctrl_rst_n),
      .i_inj_tvalid  (i_inj_tvalid),
      .o_inj_tready  (o_inj_tready),
      .i_inj_tdata   (i_inj_tdata),
      .i_inj_tkeep   (i_inj_tkeep),
      .i_inj_tlast   (i_inj_tlast),
      .i_rx_enable   (i_rx_enable),
      .i_max_len     (i_max_len),
      .i_init_done   (i_init_done),
      .i_ts          (i_ts),
      .i_ta_req      (i_ta_req),
      .o_ta_rsp      (o_ta_rsp),
      .o_core_vld    (o_core_vld),
      .i_core_rdy    (i_core_rdy),
      .o_core_data   (o_core_data),
      .o_core_ctl    (o_core_ctl),
      .o_trc         (o_trc),
      .o_evt_rx      (o_evt_rx),
      .o_evt_drop_ing(o_evt_drop_ing),
      .o_irq_drop    (o_irq_drop)
  );

endmodule : ita_unit_ing
