// ita_fv_sva_rr_arb: the properties of the arbiter's formal wrapper (ita_rr_arb_fv,
// dv/formal) restated as concurrent SVA with implications and $past, bound into the wrapper
// by the Verilator bench.
//   s_onehot     at most one grant ($onehot0)
//   s_subset     a grant only to a requester
//   s_any        some grant while any request; none and o_gnt_vld low without requests
//   s_idx        o_gnt_idx names the granted requester
//   s_keep       a grant that was not taken stays while the requests stay
//   s_rotate     a requester that was just taken is not granted next while another requests
//   s_first      after reset the lowest requester is granted first
module ita_fv_sva_rr_arb #(
    parameter int unsigned N  = 4,
    parameter int unsigned IW = (N > 1) ? $clog2(N) : 1
) (
    input logic          i_clk,
    input logic          i_rst_n,
    input logic [ N-1:0] i_req,
    input logic          i_take,
    input logic [ N-1:0] i_gnt,
    input logic [IW-1:0] i_gnt_idx,
    input logic          i_gnt_vld
);
  s_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_gnt));
  s_subset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_gnt & ~i_req) == '0);
  s_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_req != '0) |-> (i_gnt != '0));
  s_none :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_req == '0) |-> (i_gnt == '0) && !i_gnt_vld);
  s_idx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_gnt_vld |-> i_gnt[i_gnt_idx]);
  s_keep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_gnt_vld && !i_take ##1 $stable(
      i_req
  ) |-> $stable(
      i_gnt
  ));
  s_rotate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_gnt_vld && i_take ##1 ((i_req & ~$past(
      i_gnt
  )) != '0) |-> ((i_gnt & $past(
      i_gnt
  )) == '0));
  s_first :
  assert property (@(posedge i_clk) !i_rst_n ##1 i_rst_n |-> i_gnt == (i_req & (~i_req + 1'b1)));
endmodule : ita_fv_sva_rr_arb
