// ita_async_fifo: gray-pointer dual-clock FIFO with optional packet commit and rewind.
//
// Function: 2**AW entries of W bits, written in the i_wclk domain, read first-word-fall-
// through in the i_rclk domain. PKT = 1: a written entry becomes visible to the reader only
// at i_wcommit (a pulse, which may come with the last write), and i_wrewind (a pulse, which
// may come with a write that it then discards too) drops every entry written since the last
// commit. PKT = 0: each write is visible at once and i_wcommit / i_wrewind are ignored.
// Handshakes: write when i_wvalid and not o_wfull (a write while full is a defect, asserted);
// read side valid/ready.
// Crossing: only gray-coded pointers cross, each through two flops. A commit can advance the
// committed pointer by many entries at once, which gray code cannot carry, so a crossing
// pointer follows the committed one by at most one entry per write cycle.
// Latency: a committed entry is visible 3 to 4 read cycles after it crossed; o_wfree and
// o_rlevel are conservative by the same delay. o_rlevel counts the output register too, so a
// full FIFO whose output register holds an entry shows 2**AW + 1.
// Reset: either side's reset also resets the other side; the FIFO comes out empty. Each
// reset input must stay low for at least two cycles of the slower clock, so that both
// sides have cleared their pointers before either side leaves reset.
module ita_async_fifo #(
    parameter int unsigned W = 32,
    parameter int unsigned AW = 4,
    parameter bit PKT = 1'b0
) (
    // Write side
    input  logic         i_wclk,
    input  logic         i_wrst_n,
    input  logic         i_wvalid,
    input  logic [W-1:0] i_wdata,
    output logic         o_wfull,
    output logic [ AW:0] o_wfree,
    input  logic         i_wcommit,
    input  logic         i_wrewind,
    // Read side
    input  logic         i_rclk,
    input  logic         i_rrst_n,
    output logic         o_rvalid,
    output logic [W-1:0] o_rdata,
    input  logic         i_rready,
    output logic [ AW:0] o_rlevel
);

  localparam int unsigned DEPTH = 1 << AW;
  localparam logic [AW:0] DEPTH_P = (AW + 1)'(DEPTH);

  if (AW < 1 || AW > 16) begin : g_param_error
    $error("ita_async_fifo: AW must be 1 to 16");
  end

  function automatic logic [AW:0] bin2gray(logic [AW:0] b);
    return b ^ (b >> 1);
  endfunction

  function automatic logic [AW:0] gray2bin(logic [AW:0] g);
    logic [AW:0] b;
    b[AW] = g[AW];
    for (int i = int'(AW) - 1; i >= 0; i--) begin
      b[i] = b[i+1] ^ g[i];
    end
    return b;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Resets: each side is held in reset while the other side is
  // ---------------------------------------------------------------------------------------
  logic wrst_n;
  logic rrst_n;
  logic rrst_in_w_n;
  logic wrst_in_r_n;

  ita_reset_sync u_rrst_to_w (
      .i_clk  (i_wclk),
      .i_rst_n(i_rrst_n),
      .o_rst_n(rrst_in_w_n)
  );

  ita_reset_sync u_wrst_to_r (
      .i_clk  (i_rclk),
      .i_rst_n(i_wrst_n),
      .o_rst_n(wrst_in_r_n)
  );

  assign wrst_n = i_wrst_n & rrst_in_w_n;
  assign rrst_n = i_rrst_n & wrst_in_r_n;

  // ---------------------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------------------
  logic [AW:0] wptr_r;  // next entry to write (speculative in PKT mode)
  logic [AW:0] wptr_nxt;
  logic [AW:0] commit_r;  // entries up to here are committed
  logic [AW:0] commit_nxt;
  logic [AW:0] cross_r;  // committed pointer as it crosses, one step per cycle
  logic [AW:0] cross_gray_r;
  logic [AW:0] rptr_gray_sync;
  logic [AW:0] rptr_w;  // read pointer seen by the write side
  logic [AW:0] used_w;
  logic        wr_en;
  logic        rd_en;
  logic [AW:0] rptr_r;  // next entry to read from the RAM (read side)
  logic [AW:0] rptr_gray_r;

  assign used_w  = wptr_r - rptr_w;
  assign o_wfree = DEPTH_P - used_w;
  assign o_wfull = (used_w == DEPTH_P);
  assign wr_en   = i_wvalid & ~o_wfull;

  always_comb begin
    wptr_nxt   = wr_en ? (wptr_r + 1'b1) : wptr_r;
    commit_nxt = commit_r;
    if (!PKT) begin
      commit_nxt = wptr_nxt;
    end else if (i_wrewind) begin
      wptr_nxt = commit_r;
    end else if (i_wcommit) begin
      commit_nxt = wptr_nxt;
    end
  end

  always_ff @(posedge i_wclk) begin
    if (!wrst_n) begin
      wptr_r       <= '0;
      commit_r     <= '0;
      cross_r      <= '0;
      cross_gray_r <= '0;
    end else begin
      wptr_r   <= wptr_nxt;
      commit_r <= commit_nxt;
      if (cross_r != commit_r) begin
        cross_r      <= cross_r + 1'b1;
        cross_gray_r <= bin2gray(cross_r + 1'b1);
      end
    end
  end

  ita_sync_2ff #(
      .W(AW + 1)
  ) u_rptr_sync (
      .i_clk  (i_wclk),
      .i_rst_n(wrst_n),
      .i_d    (rptr_gray_r),
      .o_q    (rptr_gray_sync)
  );

  assign rptr_w = gray2bin(rptr_gray_sync);

  // ---------------------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------------------

  ita_ram_2c #(
      .W(W),
      .D(DEPTH)
  ) u_ram (
      .i_wclk (i_wclk),
      .i_we   (wr_en),
      .i_waddr(wptr_r[AW-1:0]),
      .i_wdata(i_wdata),
      .i_rclk (i_rclk),
      .i_re   (rd_en),
      .i_raddr(rptr_r[AW-1:0]),
      .o_rdata(o_rdata)
  );

  // ---------------------------------------------------------------------------------------
  // Read side: the RAM output register is the first-word-fall-through output stage
  // ---------------------------------------------------------------------------------------
  logic [AW:0] wptr_gray_sync;
  logic [AW:0] wptr_r_side;
  logic        avail;
  logic        rvalid_r;
  logic        pop;

  ita_sync_2ff #(
      .W(AW + 1)
  ) u_wptr_sync (
      .i_clk  (i_rclk),
      .i_rst_n(rrst_n),
      .i_d    (cross_gray_r),
      .o_q    (wptr_gray_sync)
  );

  assign wptr_r_side = gray2bin(wptr_gray_sync);
  assign avail       = (rptr_r != wptr_r_side);
  assign pop         = rvalid_r & i_rready;
  assign rd_en       = avail & (~rvalid_r | pop);

  always_ff @(posedge i_rclk) begin
    if (!rrst_n) begin
      rptr_r      <= '0;
      rptr_gray_r <= '0;
      rvalid_r    <= 1'b0;
    end else begin
      if (rd_en) begin
        rptr_r      <= rptr_r + 1'b1;
        rptr_gray_r <= bin2gray(rptr_r + 1'b1);
      end
      if (rd_en) begin
        rvalid_r <= 1'b1;
      end else if (pop) begin
        rvalid_r <= 1'b0;
      end
    end
  end

  assign o_rvalid = rvalid_r;
  assign o_rlevel = (wptr_r_side - rptr_r) + {{AW{1'b0}}, rvalid_r};

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  a_no_write_when_full :
  assert property (@(posedge i_wclk) disable iff (!wrst_n) i_wvalid |-> !o_wfull)
  else $error("ita_async_fifo: write while full");

  a_commit_xor_rewind :
  assert property (@(posedge i_wclk) disable iff (!wrst_n) !(PKT && i_wcommit && i_wrewind))
  else $error("ita_async_fifo: commit and rewind in one cycle");

  a_used_in_range :
  assert property (@(posedge i_wclk) disable iff (!wrst_n) used_w <= DEPTH_P)
  else $error("ita_async_fifo: occupancy above depth");

  a_cross_steps_one :
  assert property (@(posedge i_wclk) disable iff (!wrst_n) $past(
      wrst_n
  ) |-> (cross_r == $past(
      cross_r
  )) || (cross_r == $past(
      cross_r
  ) + 1'b1))
  else $error("ita_async_fifo: crossing pointer moved by more than one");

  a_rdata_stable :
  assert property (@(posedge i_rclk) disable iff (!rrst_n)
      o_rvalid && !i_rready |=> o_rvalid && $stable(
      o_rdata
  ))
  else $error("ita_async_fifo: output changed while not taken");

  a_level_in_range :
  assert property (@(posedge i_rclk) disable iff (!rrst_n) o_rlevel <= DEPTH_P + 1'b1)
  else $error("ita_async_fifo: read level above depth");

endmodule : ita_async_fifo
