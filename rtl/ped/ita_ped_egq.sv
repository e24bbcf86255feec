// ita_ped_egq: core-side egress FIFO of one port on a one-read one-write RAM, whose read
// register is the FIFO head (no output buffer of flops).
//
// Function: D words of W bits in an ita_ram_1r1w. The head is the word the RAM read last;
// it stays on the RAM's output until it is popped (the wrapper holds its read word until the
// next read). A pop reads the next word in the same cycle, so a word popped in cycle t is
// followed by the next one in t+1: one pop per cycle is sustained.
// Latency: a word pushed in cycle t is in the RAM from t+1 (a read in the cycle of the write
// returns the old word), read in t+1 when the FIFO held nothing else, and at the head in
// t+2. o_count counts pushes minus pops up to the previous cycle (the head included).
// Handshakes: i_pop only with o_head_vld; i_push only while o_count < D or with i_pop (the
// user's credits ensure it; asserted).
module ita_ped_egq #(
    parameter  int unsigned W  = 8,
    parameter  int unsigned D  = 16,
    localparam int unsigned AW = $clog2(D)
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    // Write side
    input  logic         i_push,
    input  logic [W-1:0] i_push_data,
    // Read side: head (stable until popped)
    output logic         o_head_vld,
    output logic [W-1:0] o_head,
    input  logic         i_pop,
    // Entries held
    output logic [ AW:0] o_count
);

  if (D < 4 || (D & (D - 1)) != 0) begin : g_param_error
    $error("ita_ped_egq: D must be a power of two of at least 4");
  end

  logic [AW-1:0] wr_ptr_r;
  logic [AW-1:0] rd_ptr_r;  // next word to read into the head
  logic [  AW:0] ram_cnt_r;  // words written and not yet read into the head
  logic          head_vld_r;
  logic [  AW:0] count_r;
  logic          fetch;

  // A word written before this cycle is read when the head is free or leaves now.
  assign fetch = (ram_cnt_r != '0) && (!head_vld_r || i_pop);

  ita_ram_1r1w #(
      .W(W),
      .D(D)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (fetch),
      .i_raddr(rd_ptr_r),
      .o_rdata(o_head),
      .i_we   (i_push),
      .i_waddr(wr_ptr_r),
      .i_wdata(i_push_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r   <= '0;
      rd_ptr_r   <= '0;
      ram_cnt_r  <= '0;
      head_vld_r <= 1'b0;
      count_r    <= '0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (fetch) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      ram_cnt_r  <= ram_cnt_r + (AW + 1)'(i_push) - (AW + 1)'(fetch);
      head_vld_r <= fetch || (head_vld_r && !i_pop);
      count_r    <= count_r + (AW + 1)'(i_push) - (AW + 1)'(i_pop);
    end
  end

  assign o_head_vld = head_vld_r;
  assign o_count    = count_r;

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  a_pop_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> head_vld_r)
  else $error("ita_ped_egq: pop without a head");

  a_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push && !i_pop |-> (count_r < (AW + 1)'(D)))
  else $error("ita_ped_egq: push into a full FIFO");

  a_count_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r == ram_cnt_r + (AW + 1)'(head_vld_r))
  else $error("ita_ped_egq: count does not match the words held");

  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_vld_r && !i_pop |=> head_vld_r && $stable(
      o_head
  ))
  else $error("ita_ped_egq: head changed while not popped");

endmodule : ita_ped_egq
