// ita_fv_sva_ram_fifo: the properties of the RAM FIFO's formal wrapper (ita_ram_fifo_fv,
// dv/formal) restated as concurrent SVA with implications and $past, bound into the wrapper
// by the Verilator bench; order and data are checked with its own queue of the pushes (the
// fill sweep's values included).
//   s_step       o_count moves by the pushes and pops of the previous cycle
//   s_bound      o_count never exceeds D
//   s_head       o_head_vld only while o_count is not zero
//   s_head_early ... and always then with HEAD_RAM = 0
//   s_hold       a head not popped stays, with its data
//   s_order      the head is the oldest entry pushed and not yet popped (queue)
//   s_fill       o_init_done rises D cycles after reset with FILL and stays
module ita_fv_sva_ram_fifo #(
    parameter int unsigned W        = 3,
    parameter int unsigned D        = 4,
    parameter bit          FILL     = 1'b0,
    parameter bit          HEAD_RAM = 1'b0,
    parameter int unsigned AW       = $clog2(D)
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_push,       // the sweep's pushes included
    input logic [W-1:0] i_push_data,
    input logic         i_pop,
    input logic         i_head_vld,
    input logic [W-1:0] i_head,
    input logic [ AW:0] i_count,
    input logic         i_init_done
);
  logic        [W-1:0] q         [$];
  logic                head_ok;
  int unsigned         since_rst;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q.delete();
      since_rst <= 0;
    end else begin
      if (i_pop && q.size() != 0) void'(q.pop_front());
      if (i_push) q.push_back(i_push_data);
      if (since_rst < D + 2) since_rst <= since_rst + 1;
    end
  end
  assign head_ok = (q.size() != 0) && (i_head == q[0]);

  s_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> i_count == $past(
      i_count
  ) + $past(
      i_push
  ) - $past(
      i_pop
  ));
  s_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_count) <= D);
  s_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_head_vld |-> (i_count != '0));
  s_head_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !HEAD_RAM && (i_count != '0) |-> i_head_vld);
  s_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_head_vld && !i_pop |=> i_head_vld && $stable(
      i_head
  ));
  s_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_head_vld |-> head_ok);
  s_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_init_done == (!FILL || (since_rst >= D)));
endmodule : ita_fv_sva_ram_fifo
