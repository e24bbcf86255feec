// ita_fv_sva_credit_cnt: the properties of the credit counter's formal wrapper
// (ita_credit_cnt_fv, dv/formal) restated as concurrent SVA with implications and $past, bound
// into the wrapper by the Verilator bench; it keeps its own count of the credits in flight.
//   s_conserve   o_count plus the credits in flight is MAX
//   s_avail      o_avail exactly while o_count is not zero
//   s_take       a take alone lowers the count by one the next cycle
//   s_give       a give alone raises it by one
//   s_both       a take and a give together, or neither, keep it
//   s_reset      the count is MAX the cycle after a reset
module ita_fv_sva_credit_cnt #(
    parameter int unsigned MAX = 5,
    parameter int unsigned CW  = $clog2(MAX + 1)
) (
    input logic          i_clk,
    input logic          i_rst_n,
    input logic          i_take,
    input logic          i_give,
    input logic          i_avail,
    input logic [CW-1:0] i_count
);
  int unsigned owed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) owed <= 0;
    else owed <= owed + 32'(i_take) - 32'(i_give);
  end

  s_conserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_count) + owed == MAX);
  s_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_avail == (i_count != '0));
  s_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take && !i_give |=> i_count == $past(
      i_count
  ) - 1'b1);
  s_give :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_give && !i_take |=> i_count == $past(
      i_count
  ) + 1'b1);
  s_both :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take == i_give |=> $stable(i_count));
  s_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> 32'(i_count) == MAX);
endmodule : ita_fv_sva_credit_cnt
