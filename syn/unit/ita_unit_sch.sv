// ita_unit_sch: synthesis and timing top of the egress scheduler alone, in the Edge-switch
// configuration (make synth-unit UNIT=sch) or in Lab-min (make pnr).
//
// Function: instantiates ita_sch with CFG = CFG_EDGE; every port of the unit is a port of
// this module, unchanged, so that the unit SDC puts its input and output delays on the
// unit's own ports. No logic of its own.
// Latency and handshakes: those of ita_sch.
module ita_unit_sch
  import ita_cfg_pkg::*;
  import ita_pkg::*;
#(
    // LAB = 1: CFG = CFG_LAB instead (make pnr); set by the flow settings
    parameter  bit          LAB = 1'b0,
    localparam cfg_t        CFG = LAB ? CFG_LAB : CFG_EDGE,
    localparam int unsigned NP  = all_ports(CFG),
    localparam int unsigned NQ  = total_queues(CFG)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // Queue occupancy, per global queue id
    input  ita_sch_pkg::q_pkts_t [NQ-1:0] i_q_pkts,
    // Dequeue response of the queue manager (frame length for the charges) and its hold
    input  deq_rsp_t                      i_deq_rsp,
    input  logic                          i_deq_hold,
    // Credits and pause per port
    input  logic                 [NP-1:0] i_credit_ret,
    input  logic                 [NP-1:0] i_pause,
    // Dequeue requests
    output deq_req_t                      o_deq_req,
    // Table access
    input  ta_req_t                       i_ta_req,
    output ta_rsp_t                       o_ta_rsp
);

  ita_sch #(
      .CFG    (CFG),
      .DEQ_LAT(ita_qm_pkg::QM_DEQ_LAT)
  ) u_sch (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_q_pkts    (i_q_pkts),
      .i_deq_rsp   (i_deq_rsp),
      .i_deq_hold  (i_deq_hold),
      .i_credit_ret(i_credit_ret),
      .i_pause     (i_pause),
      .o_deq_req   (o_deq_req),
      .i_ta_req    (i_ta_req),
      .o_ta_rsp    (o_ta_rsp)
  );

endmodule : ita_unit_sch
