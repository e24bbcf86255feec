// ita_unit_bm: synthesis and timing top of the buffer manager alone, in the Edge-switch
// configuration (make synth-unit UNIT=bm) or in Lab-min (make pnr).
//
// Function: instantiates ita_bm with CFG = CFG_EDGE; every port of the unit is a port of this
// module, unchanged, so that the unit SDC puts its input and output delays on the unit's own
// ports. No logic of its own.
// Latency and handshakes: those of ita_bm.
module ita_unit_bm
  import ita_cfg_pkg::*;
  import ita_pkg::*;
#(
    // LAB = 1: CFG = CFG_LAB instead (make pnr); set by the flow settings
    parameter  bit   LAB = 1'b0,
    localparam cfg_t CFG = LAB ? CFG_LAB : CFG_EDGE
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    // Words from the parser
    input  logic                                 i_vld,
    output logic                                 o_rdy,
    input  logic         [       CFG.CORE_W-1:0] i_data,
    input  core_ctl_t                            i_ctl,
    // Descriptors, credits
    input  logic                                 i_desc_vld,
    input  pkt_desc_t                            i_desc,
    output logic                                 o_res_credit,
    // Queue manager
    output enq_req_t                             o_enq,
    input  pd_cnt_t                              i_pd_free,
    // Occupancy from the queue manager, buffer occupancy out
    input  adm_cells_t   [total_queues(CFG)-1:0] i_q_cells,
    input  adm_cells_t   [   all_ports(CFG)-1:0] i_port_cells,
    output cell_cnt_t                            o_buf_used,
    // Multicast replicator: frames with copies, copy requests and their results
    output mc_frame_t                            o_mc_frm,
    input  logic                                 i_mc_frm_rdy,
    input  mc_copy_req_t                         i_mc_copy,
    output logic                                 o_mc_copy_rdy,
    output mc_copy_res_t                         o_mc_res,
    // Cell reads
    input  cell_rd_req_t                         i_rd_req,
    output cell_rd_rsp_t                         o_rd_rsp,
    output logic         [       CFG.CORE_W-1:0] o_rd_data,
    output logic                                 o_rd_hold,
    // Table access
    input  ta_req_t                              i_ta_req,
    output ta_rsp_t                              o_ta_rsp,
    // Events
    output cnt_evt_t                             o_evt_qdrop,
    output cnt_evt_t                             o_evt_drop_core,
    input  cnt_evt_t                             i_evt_drop_ped,
    output logic                                 o_evt_drop_ped_busy,
    // Interrupt event pulses, init sweep
    output logic                                 o_irq_exhausted,
    output logic                                 o_irq_no_pd,
    output cap_tap_t                             o_cap_tap,
    output logic         [       CFG.CORE_W-1:0] o_cap_data,
    // Packet-trace taps (buffer manager and replicator stages)
    output trc_tap_t                             o_trc_bm,
    output trc_tap_t                             o_trc_mcr,
    output logic                                 o_init_done
);

  ita_bm #(
      .CFG(CFG)
  ) u_bm (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_vld              (i_vld),
      .o_rdy              (o_rdy),
      .i_data             (i_data),
      .i_ctl              (i_ctl),
      .i_desc_vld         (i_desc_vld),
      .i_desc             (i_desc),
      .o_res_credit       (o_res_credit),
      .o_enq              (o_enq),
      .i_pd_free          (i_pd_free),
      .i_q_cells          (i_q_cells),
      .i_port_cells       (i_port_cells),
      .o_buf_used         (o_buf_used),
      .o_mc_frm           (o_mc_frm),
      .i_mc_frm_rdy       (i_mc_frm_rdy),
      .i_mc_copy          (i_mc_copy),
      .o_mc_copy_rdy      (o_mc_copy_rdy),
      .o_mc_res           (o_mc_res),
      .i_rd_req           (i_rd_req),
      .o_rd_rsp           (o_rd_rsp),
      .o_rd_data          (o_rd_data),
      .o_rd_hold          (o_rd_hold),
      .i_ta_req           (i_ta_req),
      .o_ta_rsp           (o_ta_rsp),
      .o_evt_qdrop        (o_evt_qdrop),
      .o_evt_drop_core    (o_evt_drop_core),
      .i_evt_drop_ped     (i_evt_drop_ped),
      .o_evt_drop_ped_busy(o_evt_drop_ped_busy),
      .o_irq_exhausted    (o_irq_exhausted),
      .o_irq_no_pd        (o_irq_no_pd),
      .o_cap_tap          (o_cap_tap),
      .o_cap_data         (o_cap_data),
      .o_trc_bm           (o_trc_bm),
      .o_trc_mcr          (o_trc_mcr),
      .o_init_done        (o_init_done)
  );

endmodule : ita_unit_bm
