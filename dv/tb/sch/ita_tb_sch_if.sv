// ita_tb_sch_if: every port of ita_sch, sized for the largest configuration (a smaller
// configuration uses the low entries). The bench drives the inputs on the falling edge of clk
// and samples the outputs there.
interface ita_tb_sch_if (
    input logic clk
);
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_sch_pkg::*;

  localparam int unsigned MAXQ = (MAX_PORTS + 1) * MAX_QUEUES;

  logic                   rst_n;
  longint                 cyc;
  q_pkts_t  [   MAXQ-1:0] q_pkts;
  deq_rsp_t               deq_rsp;
  logic                   deq_hold;
  logic     [MAX_PORTS:0] credit_ret;
  logic     [MAX_PORTS:0] pause;
  deq_req_t               deq_req;
  ta_req_t                ta_req;
  ta_rsp_t                ta_rsp;
endinterface : ita_tb_sch_if
