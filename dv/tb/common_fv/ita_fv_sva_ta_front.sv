// ita_fv_sva_ta_front: the properties of the table-access front end's formal wrapper
// (ita_ta_front_fv, dv/formal) restated as concurrent SVA with implications, ## and $past,
// bound into the wrapper by the Verilator bench.
//   s_capture    a captured request is pending in the next cycle, with its fields
//   s_served     a served request not replaced is no longer pending in the next cycle
//   s_rsp        a serve is answered two cycles later with the captured tag and its error
//   s_rdata      ... with the read data of the cycle after it for a read without error,
//                zero data otherwise
//   s_direct     a direct request is answered in the next cycle with its tag and error
//   s_cause      every response has a serve two cycles or a direct request one cycle before
//   s_idle       every response field is zero between responses
//   s_claim      pulse: a claim only after a waiting cycle; level: never in the cycle after
//                a capture, and held while the access waits
module ita_fv_sva_ta_front #(
    parameter int unsigned TGW    = 2,
    parameter int unsigned FW     = 2,
    parameter int unsigned RW     = 2,
    parameter int unsigned CLAIM  = 1,
    parameter bit          DIRECT = 1'b0
) (
    input logic           i_clk,
    input logic           i_rst_n,
    input logic           i_own,
    input logic           i_direct,      // the wrapper's direct (own, DIRECT and i_direct)
    input logic [TGW-1:0] i_tag,
    input logic           i_wr,
    input logic [ FW-1:0] i_fields,
    input logic           i_direct_err,
    input logic           i_serve,
    input logic           i_err,
    input logic           i_waiting,
    input logic [ RW-1:0] i_rdata,
    input logic           i_pend,
    input logic           i_o_wr,
    input logic [ FW-1:0] i_o_fields,
    input logic [TGW-1:0] i_cap_tag,     // the wrapper's copy of the captured tag
    input logic           i_cap_wr,
    input logic           i_claim,
    input logic           i_rsp_vld,
    input logic [TGW-1:0] i_rsp_tag,
    input logic           i_rsp_err,
    input logic [ RW-1:0] i_rsp_rdata
);
  s_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_own && !i_direct |=> i_pend && (i_o_wr == $past(
      i_wr
  )) && (i_o_fields == $past(
      i_fields
  )));
  s_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_serve && !i_own |=> !i_pend);
  s_rsp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_serve |-> ##2 i_rsp_vld && (i_rsp_tag == $past(
      i_cap_tag, 2
  )) && (i_rsp_err == $past(
      i_err, 2
  )));
  s_rdata :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_serve |-> ##2 (i_rsp_rdata == (($past(
      i_cap_wr, 2
  ) || $past(
      i_err, 2
  )) ? '0 : $past(
      i_rdata
  ))));
  s_direct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_direct |=> i_rsp_vld && (i_rsp_tag == $past(
      i_tag
  )) && (i_rsp_err == $past(
      i_direct_err
  )));
  s_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsp_vld |-> $past(
      i_serve, 2
  ) || $past(
      i_direct
  ));
  s_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_rsp_vld |-> (i_rsp_tag == '0) && !i_rsp_err && (i_rsp_rdata == '0));
  s_claim_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (CLAIM == 1) && i_claim |-> $past(
      i_waiting
  ));
  s_claim_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (CLAIM == 2) && i_own && !i_direct |=> !i_claim);
  s_claim_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (CLAIM == 2) && i_claim && i_waiting && !i_own |=> i_claim);
  s_claim_none :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (CLAIM == 0) |-> !i_claim);
endmodule : ita_fv_sva_ta_front
