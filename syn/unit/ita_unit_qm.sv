// ita_unit_qm: synthesis and timing top of the queue manager alone, in the Edge-switch
// configuration (make synth-unit UNIT=qm) or in Lab-min (make pnr).
//
// Function: instantiates ita_qm with CFG = CFG_EDGE; every port of the unit is a port of
// this module, unchanged, so that the unit SDC puts its input and output delays on the
// unit's own ports. No logic of its own.
// Latency and handshakes: those of ita_qm.
module ita_unit_qm
  import ita_cfg_pkg::*;
  import ita_pkg::*;
#(
    // LAB = 1: CFG = CFG_LAB instead (make pnr); set by the flow settings
    parameter  bit   LAB = 1'b0,
    localparam cfg_t CFG = LAB ? CFG_LAB : CFG_EDGE
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // Timestamp
    input  ts_t                                i_ts,
    // Enqueue
    input  enq_req_t                           i_enq,
    output pd_cnt_t                            o_pd_free,
    // Dequeue
    input  deq_req_t                           i_deq,
    output deq_rsp_t                           o_deq_rsp,
    // Queue status
    output pd_cnt_t    [total_queues(CFG)-1:0] o_q_pkts,
    // Occupancy in cells, per queue and per port (admission), per queue (watermarks); dequeue
    // hold to the scheduler
    output adm_cells_t [total_queues(CFG)-1:0] o_q_cells,
    output adm_cells_t [   all_ports(CFG)-1:0] o_port_cells,
    output cell_cnt_t  [total_queues(CFG)-1:0] o_q_cells_wm,
    output logic                               o_deq_hold,
    // Events
    output cnt_evt_t                           o_evt_enq,
    output cnt_evt_t                           o_evt_deq,
    // Table access, init sweep
    input  ta_req_t                            i_ta_req,
    output ta_rsp_t                            o_ta_rsp,
    output logic                               o_init_done
);

  ita_qm #(
      .CFG(CFG)
  ) u_qm (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ts        (i_ts),
      .i_enq       (i_enq),
      .o_pd_free   (o_pd_free),
      .i_deq       (i_deq),
      .o_deq_rsp   (o_deq_rsp),
      .o_q_pkts    (o_q_pkts),
      .o_q_cells   (o_q_cells),
      .o_port_cells(o_port_cells),
      .o_q_cells_wm(o_q_cells_wm),
      .o_deq_hold  (o_deq_hold),
      .o_evt_enq   (o_evt_enq),
      .o_evt_deq   (o_evt_deq),
      .i_ta_req    (i_ta_req),
      .o_ta_rsp    (o_ta_rsp),
      .o_init_done (o_init_done)
  );

endmodule : ita_unit_qm
