// ita_tb_ing_ta_if: table-access bus of the aggregator testbench (core clock): the request
// broadcast to the units and the aggregator's response (interfaces chapter, table-access bus).
// A request is a one-cycle pulse of req.vld; the owning unit answers with a one-cycle pulse
// of rsp.vld; a unit drives zeros on rsp otherwise (the top level ORs the responses).
interface ita_tb_ing_ta_if (
    input logic clk
);
  import ita_pkg::*;

  ta_req_t req;  // to the aggregator
  ta_rsp_t rsp;  // from the aggregator
endinterface : ita_tb_ing_ta_if
