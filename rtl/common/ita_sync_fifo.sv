// ita_sync_fifo: synchronous first-word-fall-through FIFO in flops.
//
// Function: D entries of W bits (D a power of two, meant for small D; larger queues use a RAM
// wrapper). o_rdata is the oldest entry while o_rvalid is high.
// Handshakes: write side i_wvalid/o_wready (o_wready = not full), read side o_rvalid/i_rready.
// A write and a read in the same cycle on a full FIFO: the write is refused (o_wready low).
// Latency: an entry written in cycle t is readable in cycle t+1.
module ita_sync_fifo #(
    parameter int unsigned W  = 32,
    parameter int unsigned D  = 4,
    parameter int unsigned AW = (D > 1) ? $clog2(D) : 1
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    // Write side
    input  logic         i_wvalid,
    output logic         o_wready,
    input  logic [W-1:0] i_wdata,
    // Read side
    output logic         o_rvalid,
    input  logic         i_rready,
    output logic [W-1:0] o_rdata,
    // Occupancy
    output logic [ AW:0] o_count
);

  if (D < 2 || (D & (D - 1)) != 0) begin : g_param_error
    $error("ita_sync_fifo: D must be a power of two, at least 2");
  end

  logic [W-1:0] mem_r  [D];
  logic [ AW:0] wptr_r;
  logic [ AW:0] rptr_r;
  logic         push;
  logic         pop;

  assign o_count  = wptr_r - rptr_r;
  assign o_wready = (o_count != (AW + 1)'(D));
  assign o_rvalid = (o_count != '0);
  assign push     = i_wvalid & o_wready;
  assign pop      = o_rvalid & i_rready;
  assign o_rdata  = mem_r[rptr_r[AW-1:0]];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wptr_r <= '0;
      rptr_r <= '0;
    end else begin
      if (push) begin
        wptr_r <= wptr_r + 1'b1;
      end
      if (pop) begin
        rptr_r <= rptr_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      mem_r[wptr_r[AW-1:0]] <= i_wdata;
    end
  end

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count <= (AW + 1)'(D))
  else $error("ita_sync_fifo: count above depth");

  a_rdata_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rvalid && !i_rready |=> o_rvalid && $stable(
      o_rdata
  ))
  else $error("ita_sync_fifo: output changed while not taken");

endmodule : ita_sync_fifo
