// ita_fv_sva_skid_buf: the properties of the skid buffer's formal wrapper (ita_skid_buf_fv,
// dv/formal) restated as concurrent SVA with implications and $past, bound into the wrapper
// by the Verilator bench; order and data are checked with its own queue.
//   s_ready      o_ready exactly while fewer than two items are held
//   s_valid      o_valid exactly while an item is held
//   s_hold       an offered item stays offered with the same data until taken
//   s_next       an item taken by an empty buffer is offered the next cycle
//   s_order      the offered item is the oldest taken and not yet passed on (queue)
module ita_fv_sva_skid_buf #(
    parameter int unsigned W = 4
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_valid,
    input logic [W-1:0] i_data,
    input logic         i_ready,
    input logic         i_o_ready,
    input logic         i_o_valid,
    input logic [W-1:0] i_o_data
);
  logic                in_take;
  logic                out_take;
  logic        [W-1:0] q        [$];
  int unsigned         held;
  logic                head_ok;

  assign in_take  = i_valid && i_o_ready;
  assign out_take = i_o_valid && i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q.delete();
    end else begin
      if (out_take && q.size() != 0) void'(q.pop_front());
      if (in_take) q.push_back(i_data);
    end
  end
  assign held    = q.size();
  assign head_ok = (q.size() == 0) || (i_o_data == q[0]);

  s_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_o_ready == (held < 2));
  s_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_o_valid == (held != 0));
  s_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_o_valid && !i_ready |=> i_o_valid && $stable(
      i_o_data
  ));
  s_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_take && !i_o_valid |=> i_o_valid && (i_o_data == $past(
      i_data
  )));
  s_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_o_valid |-> head_ok);
endmodule : ita_fv_sva_skid_buf
