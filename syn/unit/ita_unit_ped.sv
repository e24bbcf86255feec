// ita_unit_ped: synthesis and timing top of the dispatcher alone, in the Edge-switch
// configuration (make synth-unit UNIT=ped) or in Lab-min (make pnr).
//
// Function: instantiates ita_ped with CFG = CFG_EDGE and BM_RD_LAT = ita_bm_pkg::BM_RD_LAT,
// as the top does; every port of the unit is a port of this module, unchanged, so that the
// unit SDC puts its input and output delays on the unit's own ports, each against the clock
// of its domain. No logic of its own.
// Latency and handshakes: those of ita_ped.
module ita_unit_ped
  import ita_cfg_pkg::*;
  import ita_pkg::*;
#(
    // LAB = 1: CFG = CFG_LAB instead (make pnr); set by the flow settings
    parameter  bit          LAB = 1'b0,
    localparam cfg_t        CFG = LAB ? CFG_LAB : CFG_EDGE,
    localparam int unsigned NP  = all_ports(CFG),
    localparam int unsigned NM  = CFG.NPORTS
) (
    // Core clock and reset
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    // Dequeue responses
    input  deq_rsp_t                            i_deq_rsp,
    // Credits and pause to the scheduler
    output logic         [        NP-1:0]       o_credit_ret,
    output logic         [        NP-1:0]       o_pause,
    // Cell reads and their responses
    output cell_rd_req_t                        o_rd_req,
    input  cell_rd_rsp_t                        i_rd_rsp,
    input  logic         [CFG.CORE_W-1:0]       i_rd_data,
    // Read hold from BM
    input  logic                                i_rd_hold,
    // Transmit enable per MAC port
    input  logic         [        NM-1:0]       i_tx_enable,
    // Router MAC (quasi-static) and the end of the next-hop table's reset sweep
    input  mac_t                                i_router_mac,
    output logic                                o_init_done,
    // Table access
    input  ta_req_t                             i_ta_req,
    output ta_rsp_t                             o_ta_rsp,
    // Timestamp (transmit trace records)
    input  ts_t                                 i_ts,
    // Events, interrupt event
    output cnt_evt_t                            o_evt_tx,
    output cnt_evt_t                            o_evt_drop,
    input  logic                                i_evt_drop_busy,
    output logic                                o_irq_underrun,
    // Packet-trace taps
    output trc_tap_t                            o_trc_edit,
    output trc_tap_t                            o_trc_tx,
    // MAC egress ports (tx_clk per port)
    input  logic         [        NM-1:0]       i_tx_clk,
    // The transmit resets also enter the reset synchronizers of the crossing FIFOs.
    /* verilator lint_off SYNCASYNCNET */
    input  logic         [        NM-1:0]       i_tx_rst_n,
    /* verilator lint_on SYNCASYNCNET */
    output logic         [        NM-1:0]       o_tx_tvalid,
    input  logic         [        NM-1:0]       i_tx_tready,
    output logic         [        NM-1:0][63:0] o_tx_tdata,
    output logic         [        NM-1:0][ 7:0] o_tx_tkeep,
    output logic         [        NM-1:0]       o_tx_tlast,
    output logic         [        NM-1:0]       o_tx_tuser,
    input  logic         [        NM-1:0]       i_tx_pause,
    // CPU trap stream (ctrl_clk)
    input  logic                                i_ctrl_clk,
    input  logic                                i_ctrl_rst_n,
    output logic                                o_trap_tvalid,
    input  logic                                i_trap_tready,
    output logic         [          63:0]       o_trap_tdata,
    output logic         [           7:0]       o_trap_tkeep,
    output logic                                o_trap_tlast,
    output logic                                o_trap_tuser
);

  ita_ped #(
      .CFG      (CFG),
      .BM_RD_LAT(ita_bm_pkg::BM_RD_LAT)
  ) u_ped (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_deq_rsp      (i_deq_rsp),
      .o_credit_ret   (o_credit_ret),
      .o_pause        (o_pause),
      .o_rd_req       (o_rd_req),
      .i_rd_rsp       (i_rd_rsp),
      .i_rd_data      (i_rd_data),
      .i_rd_hold      (i_rd_hold),
      .i_tx_enable    (i_tx_enable),
      .i_router_mac   (i_router_mac),
      .o_init_done    (o_init_done),
      .i_ta_req       (i_ta_req),
      .o_ta_rsp       (o_ta_rsp),
      .i_ts           (i_ts),
      .o_evt_tx       (o_evt_tx),
      .o_evt_drop     (o_evt_drop),
      .i_evt_drop_busy(i_evt_drop_busy),
      .o_irq_underrun (o_irq_underrun),
      .o_trc_edit     (o_trc_edit),
      .o_trc_tx       (o_trc_tx),
      .i_tx_clk       (i_tx_clk),
      .i_tx_rst_n     (i_tx_rst_n),
      .o_tx_tvalid    (o_tx_tvalid),
      .i_tx_tready    (i_tx_tready),
      .o_tx_tdata     (o_tx_tdata),
      .o_tx_tkeep     (o_tx_tkeep),
      .o_tx_tlast     (o_tx_tlast),
      .o_tx_tuser     (o_tx_tuser),
      .i_tx_pause     (i_tx_pause),
      .i_ctrl_clk     (i_ctrl_clk),
      .i_ctrl_rst_n   (i_ctrl_rst_n),
      .o_trap_tvalid  (o_trap_tvalid),
      .i_trap_tready  (i_trap_tready),
      .o_trap_tdata   (o_trap_tdata),
      .o_trap_tkeep   (o_trap_tkeep),
      .o_trap_tlast   (o_trap_tlast),
      .o_trap_tuser   (o_trap_tuser)
  );

endmodule : ita_unit_ped
