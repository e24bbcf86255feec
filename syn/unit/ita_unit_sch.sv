// ita_unit_sch: synthesis and timing top of the egress scheduler alone, in the Edge-switch
// configuration (make synth-unit UNIT=sch).
//
// Function: instantiates ita_sch with CFG = CFG_EDGE; every port of the unit is a port of
// this module, unchanged, so that the unit SDC puts its input and output delays on the
// unit's own ports. No logic of its own.
// Latency and handshakes: those of ita_sch.
module ita_unit_sch
  import ita_cfg_pkg::*;
  import ita_pkg::*;
#(
    localparam cfg_t        CFG = CFG_EDGE,
    localparam int unsigned NP  = all_ports(CFG),
    localparam int unsigned NQ  = total_queues(CFG)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // Queue occupancy, per global queue id
    input  ita_sch_pkg::q_pkts_t [NQ-1:0] i_q_pkts,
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
      .CFG(CFG)
  ) u_sch (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_q_pkts    (i_q_pkts),
      .i_credit_ret(i_credit_ret),
      .i_pause     (i_pause),
      .o_deq_req   (o_deq_req),
      .i_ta_req    (i_ta_req),
      .o_ta_rsp    (o_ta_rsp)
  );

endmodule : ita_unit_sch
