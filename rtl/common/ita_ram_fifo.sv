// ita_ram_fifo: first-word-fall-through FIFO of D entries on a one-read one-write RAM, used
// for free lists (cells, packet descriptors) and RAM-sized queues.
//
// Function: one push and one pop per cycle. The RAM holds the entries behind a two-entry
// output buffer; a push that finds the RAM part empty goes straight into the output buffer.
// FILL = 1 (free list): after reset a sweep pushes the values 0..D-1, one per cycle, then
// raises o_init_done; i_push must stay low until then.
// Latency: an entry pushed in cycle c is at the head (o_head_vld) in cycle c+1 when the FIFO
// was empty. o_count counts pushes minus pops up to the previous cycle.
// Invariant (asserted): whenever o_count is not zero, o_head_vld is high, so a user that
// counts never meets an empty head. The RAM is read ahead: it holds an entry only when the
// output buffer and the read in flight hold two.
// Handshakes: i_pop only while o_head_vld; i_push only while o_count < D (or with i_pop).
module ita_ram_fifo #(
    parameter int unsigned W    = 8,
    parameter int unsigned D    = 16,
    parameter bit          FILL = 1'b0,
    parameter int unsigned AW   = $clog2(D)
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    // Write side
    input  logic         i_push,
    input  logic [W-1:0] i_push_data,
    // Read side
    output logic         o_head_vld,
    output logic [W-1:0] o_head,
    input  logic         i_pop,
    // Status
    output logic [ AW:0] o_count,
    output logic         o_init_done
);

  if (D < 4 || (D & (D - 1)) != 0 || AW != $clog2(D) || (FILL && W < AW)) begin : g_param_error
    $error("ita_ram_fifo: D must be a power of two of at least 4, W must hold D-1 with FILL");
  end

  // Fill sweep
  logic          filling;

  // RAM part
  logic [AW-1:0] wr_ptr_r;
  logic [AW-1:0] rd_ptr_r;
  logic [  AW:0] ram_cnt_r;
  logic          inflight_r;
  logic [ W-1:0] ram_rdata;
  logic          fetch;
  logic          ram_we;

  // Output buffer
  logic [   1:0] ob_cnt_r;
  logic [ W-1:0] ob0_r;
  logic [ W-1:0] ob1_r;
  logic [   1:0] ob_keep;
  logic          bypass;
  logic [ W-1:0] first_in;

  // Push of this cycle (the sweep or the user)
  logic          push;
  logic [ W-1:0] push_data;
  logic [  AW:0] count_r;

  if (FILL) begin : g_fill
    logic [AW:0] fill_ptr_r;
    assign filling = !fill_ptr_r[AW];
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        fill_ptr_r <= '0;
      end else if (filling) begin
        fill_ptr_r <= fill_ptr_r + 1'b1;
      end
    end
    assign push      = filling | i_push;
    assign push_data = filling ? W'(fill_ptr_r[AW-1:0]) : i_push_data;
  end else begin : g_nofill
    assign filling   = 1'b0;
    assign push      = i_push;
    assign push_data = i_push_data;
  end
  assign o_init_done = !filling;

  // Entries of the output buffer that stay after the pop of this cycle.
  assign ob_keep = ob_cnt_r - {1'b0, i_pop};

  // A push goes to the output buffer when nothing older is left in the RAM (the read in
  // flight lands this cycle, in front of it) and the buffer has room after the landing.
  assign bypass = push && (ram_cnt_r == '0) && ((ob_keep + {1'b0, inflight_r}) < 2'd2);
  assign ram_we = push && !bypass;

  // Read ahead while the output buffer and the read in flight hold fewer than two entries
  // after this cycle's pop.
  assign fetch = (ram_cnt_r != '0) && ((ob_keep + {1'b0, inflight_r}) < 2'd2);

  ita_ram_1r1w #(
      .W(W),
      .D(D)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (fetch),
      .i_raddr(rd_ptr_r),
      .o_rdata(ram_rdata),
      .i_we   (ram_we),
      .i_waddr(wr_ptr_r),
      .i_wdata(push_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r   <= '0;
      rd_ptr_r   <= '0;
      ram_cnt_r  <= '0;
      inflight_r <= 1'b0;
      ob_cnt_r   <= '0;
      count_r    <= '0;
    end else begin
      if (ram_we) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (fetch) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      ram_cnt_r  <= ram_cnt_r + {{AW{1'b0}}, ram_we} - {{AW{1'b0}}, fetch};
      inflight_r <= fetch;
      ob_cnt_r   <= ob_keep + {1'b0, inflight_r} + {1'b0, bypass};
      count_r    <= count_r + {{AW{1'b0}}, push} - {{AW{1'b0}}, i_pop};
    end
  end

  // Output buffer data: the kept entries, then the landing RAM word, then the bypassed push.
  assign first_in = inflight_r ? ram_rdata : push_data;

  always_ff @(posedge i_clk) begin
    if (i_pop || ob_cnt_r == 2'd0) begin
      ob0_r <= (ob_keep != 2'd0) ? ob1_r : first_in;
    end
    if (ob_keep == 2'd1) begin
      ob1_r <= first_in;
    end else if (ob_keep == 2'd0) begin
      ob1_r <= push_data;
    end
  end

  assign o_head_vld = (ob_cnt_r != 2'd0);
  assign o_head     = ob0_r;
  assign o_count    = count_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  a_pop_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_vld)
  else $error("ita_ram_fifo: pop of an empty head");
  a_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push && !i_pop |-> (count_r < (AW + 1)'(D)))
  else $error("ita_ram_fifo: push into a full FIFO");
  a_push_in_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) filling |-> !i_push)
  else $error("ita_ram_fifo: push during the fill sweep");
  a_count_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (count_r != '0) |-> o_head_vld)
  else $error("ita_ram_fifo: entries counted but no head");
  a_count_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r == ram_cnt_r + (AW + 1)'(ob_cnt_r) + (AW + 1)'(inflight_r))
  else $error("ita_ram_fifo: count does not match the entries held");
  a_ob_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ob_cnt_r + {1'b0, inflight_r}) <= 2'd2)
  else $error("ita_ram_fifo: output buffer overrun");

endmodule : ita_ram_fifo
