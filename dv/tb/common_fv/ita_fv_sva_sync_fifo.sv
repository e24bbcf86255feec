// ita_fv_sva_sync_fifo: the properties of the synchronous FIFO's formal wrapper
// (ita_sync_fifo_fv, dv/formal) restated as concurrent SVA with implications and $past, bound
// into the wrapper by the Verilator bench; order and data are checked with its own queue.
//   s_step       o_count moves by the handshakes of the previous cycle
//   s_full       a full FIFO refuses writes; o_wready is high below full
//   s_empty      o_rvalid exactly while o_count is not zero
//   s_hold       an offered entry stays offered with the same data until taken
//   s_next       an entry written into an empty FIFO is offered the next cycle
//   s_order      the offered entry is the oldest written and not yet read (queue)
module ita_fv_sva_sync_fifo #(
    parameter int unsigned W  = 4,
    parameter int unsigned D  = 4,
    parameter int unsigned AW = (D > 1) ? $clog2(D) : 1
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_wvalid,
    input logic [W-1:0] i_wdata,
    input logic         i_rready,
    input logic         i_wready,
    input logic         i_rvalid,
    input logic [W-1:0] i_rdata,
    input logic [ AW:0] i_count
);
  logic         push;
  logic         pop;
  logic [W-1:0] q       [$];
  logic         head_ok;

  assign push = i_wvalid && i_wready;
  assign pop  = i_rvalid && i_rready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q.delete();
    end else begin
      if (pop && q.size() != 0) void'(q.pop_front());
      if (push) q.push_back(i_wdata);
    end
  end
  assign head_ok = (q.size() == 0) || (i_rdata == q[0]);

  s_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> i_count == $past(
      i_count
  ) + $past(
      push
  ) - $past(
      pop
  ));
  s_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wready == (32'(i_count) < D));
  s_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rvalid == (i_count != '0));
  s_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rvalid && !i_rready |=> i_rvalid && $stable(
      i_rdata
  ));
  s_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push && (i_count == '0) |=> i_rvalid && (i_rdata == $past(
      i_wdata
  )));
  s_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rvalid |-> head_ok);
endmodule : ita_fv_sva_sync_fifo
