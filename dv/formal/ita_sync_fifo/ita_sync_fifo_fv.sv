// ita_sync_fifo_fv: formal wrapper of the synchronous FIFO ita_sync_fifo.
//
// Function: instantiates ita_sync_fifo with free write data, valids and readies. An
// independent occupancy count and a two-slot tracker check the FIFO: the solver marks any
// one accepted write (i_mark), the tracker records its data and the data of the write after
// it, and counts the entries ahead of each as reads complete. When a tracked entry has none
// ahead it must be the one offered at the output, so any two consecutive entries leave in
// order with their data, none is lost, duplicated or overtaken. Properties (each one clocked
// 'assert property' of a single expression, read by the proof and run as concurrent SVA by
// the Verilator bench dv/tb/common_fv):
//   p_count      o_count equals the wrapper's count of writes minus reads
//   p_bound      o_count never exceeds D
//   p_flags      o_wready is low exactly when full, o_rvalid high exactly when not empty
//   p_first      the first tracked entry, when at the head, is offered with its data
//   p_second     the second tracked entry, when at the head, is offered with its data
//   p_behind     while both are held, the second is exactly one entry behind the first
// No assumptions: every input sequence is legal (a write to a full FIFO is refused).
module ita_sync_fifo_fv #(
    parameter int unsigned W  = 4,
    parameter int unsigned D  = 4,
    parameter int unsigned AW = (D > 1) ? $clog2(D) : 1
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_wvalid,
    input logic [W-1:0] i_wdata,
    input logic         i_rready,
    input logic         i_mark
);

`ifdef FORMAL
  // The proof starts in reset; from then on reset may come at any time.
  logic fv_first_r = 1'b1;
  always_ff @(posedge i_clk) fv_first_r <= 1'b0;
  a_start_in_reset :
  assume property (@(posedge i_clk) !fv_first_r || !i_rst_n);
`endif

  logic         wready;
  logic         rvalid;
  logic [W-1:0] rdata;
  logic [ AW:0] count;

  ita_sync_fifo #(
      .W (W),
      .D (D),
      .AW(AW)
  ) u_dut (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_wvalid(i_wvalid),
      .o_wready(wready),
      .i_wdata (i_wdata),
      .o_rvalid(rvalid),
      .i_rready(i_rready),
      .o_rdata (rdata),
      .o_count (count)
  );

  logic push;
  logic pop;

  assign push = i_wvalid && wready;
  assign pop  = rvalid && i_rready;

  // Occupancy as the environment counts it
  logic [AW:0] occ_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_r <= '0;
    end else begin
      occ_r <= occ_r + (AW + 1)'(push) - (AW + 1)'(pop);
    end
  end

  // Two-slot tracker: t1 is the marked entry, t2 the entry written after it. ahead = entries
  // in front of the tracked one; in = the tracked entry is still held by the FIFO.
  logic         t1_in_r;
  logic         t1_done_r;  // t1 was recorded (and maybe already read)
  logic [W-1:0] t1_data_r;
  logic [ AW:0] t1_ahead_r;
  logic         t2_in_r;
  logic         t2_done_r;
  logic [W-1:0] t2_data_r;
  logic [ AW:0] t2_ahead_r;
  logic         rec1;
  logic         rec2;

  assign rec1 = push && i_mark && !t1_done_r;
  assign rec2 = push && t1_done_r && !t2_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t1_in_r   <= 1'b0;
      t1_done_r <= 1'b0;
      t2_in_r   <= 1'b0;
      t2_done_r <= 1'b0;
    end else begin
      if (rec1) begin
        t1_in_r    <= 1'b1;
        t1_done_r  <= 1'b1;
        t1_data_r  <= i_wdata;
        t1_ahead_r <= count - (AW + 1)'(pop);
      end else if (t1_in_r && pop) begin
        if (t1_ahead_r == '0) t1_in_r <= 1'b0;
        else t1_ahead_r <= t1_ahead_r - 1'b1;
      end
      if (rec2) begin
        t2_in_r    <= 1'b1;
        t2_done_r  <= 1'b1;
        t2_data_r  <= i_wdata;
        t2_ahead_r <= count - (AW + 1)'(pop);
      end else if (t2_in_r && pop) begin
        if (t2_ahead_r == '0) t2_in_r <= 1'b0;
        else t2_ahead_r <= t2_ahead_r - 1'b1;
      end
    end
  end

  p_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count == occ_r);

  p_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count) <= D);

  p_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (wready == (32'(count) != D)) && (rvalid == (count != '0)));

  p_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(t1_in_r && (t1_ahead_r == '0)) || (rvalid && (rdata == t1_data_r)));

  p_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(t2_in_r && (t2_ahead_r == '0)) || (rvalid && (rdata == t2_data_r)));

  p_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(t1_in_r && t2_in_r) || (t2_ahead_r == t1_ahead_r + 1'b1));

  // Reachability of the interesting states (cover task of the proof script)
  c_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count) == D);
  c_pair_out :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) t2_done_r && !t2_in_r && (D > 1));

endmodule : ita_sync_fifo_fv
