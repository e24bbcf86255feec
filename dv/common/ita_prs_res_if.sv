// ita_prs_res_if: the parse-result output of the header parser, its credit return and the
// result hold.
//
// Function: res_vld is high one cycle per parse result with res; res_credit is a one-cycle
// pulse from the buffer-manager model returning one descriptor credit; res_hold is the hold
// of the lookup path: while it is high the parser lets no new result out in that cycle
// (specification, "Interfaces between units", parse result). No ready: the parser issues a
// result only while it holds a credit.
interface ita_prs_res_if (
    input logic clk
);
  import ita_pkg::*;

  logic          res_vld;  // a parse result this cycle
  parse_result_t res;  // the result
  logic          res_credit;  // one descriptor credit returned to the parser
  logic          res_hold;  // no new result may leave in this cycle
  logic          irq_malformed;  // malformed-frame interrupt pulse
endinterface : ita_prs_res_if
