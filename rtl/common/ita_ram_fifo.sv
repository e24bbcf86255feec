// ita_ram_fifo: first-word-fall-through FIFO of D entries on a one-read one-write RAM, used
// for free lists (cells, packet descriptors), RAM-sized queues and egress FIFOs.
//
// Function: one push and one pop per cycle. HEAD_RAM = 0: the RAM holds the entries behind a
// two-entry output buffer of flops; a push that finds the RAM part empty goes straight into
// the output buffer. HEAD_RAM = 1: the RAM's read register is the head (no output buffer);
// a pop reads the next entry in the same cycle. FILL = 1 (free list): after reset a sweep
// pushes the values 0..D-1, one per cycle, then raises o_init_done; i_push stays low until.
// Latency: an entry pushed in cycle c into an empty FIFO is at the head (o_head_vld) in c+1
// (HEAD_RAM = 0) or c+2 (HEAD_RAM = 1). o_count counts pushes minus pops up to the previous
// cycle. Invariant (asserted, HEAD_RAM = 0): whenever o_count is not zero, o_head_vld is
// high, so a user that counts never meets an empty head; the RAM is read ahead, holding an
// entry only when the output buffer and the read in flight hold two.
// Handshakes: i_pop only while o_head_vld; i_push only while o_count < D (or with i_pop);
// with HEAD_RAM = 1 the head stays until popped (asserted).
module ita_ram_fifo #(
    parameter int unsigned W        = 8,
    parameter int unsigned D        = 16,
    parameter bit          FILL     = 1'b0,
    parameter bit          HEAD_RAM = 1'b0,
    parameter int unsigned AW       = $clog2(D)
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
  logic          fetch;
  logic          ram_we;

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

  // Pointers and counts, common to both heads
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r  <= '0;
      rd_ptr_r  <= '0;
      ram_cnt_r <= '0;
      count_r   <= '0;
    end else begin
      if (ram_we) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (fetch) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      ram_cnt_r <= ram_cnt_r + {{AW{1'b0}}, ram_we} - {{AW{1'b0}}, fetch};
      count_r   <= count_r + {{AW{1'b0}}, push} - {{AW{1'b0}}, i_pop};
    end
  end

  assign o_count = count_r;

  if (HEAD_RAM) begin : g_head_ram
    // The head is the RAM's read register: a word written before this cycle is read when
    // the head is free or leaves now (a read in the cycle of the write returns the old word).
    logic head_vld_r;

    assign ram_we = push;
    assign fetch  = (ram_cnt_r != '0) && (!head_vld_r || i_pop);

    ita_ram_1r1w #(
        .W(W),
        .D(D)
    ) u_ram (
        .i_clk  (i_clk),
        .i_re   (fetch),
        .i_raddr(rd_ptr_r),
        .o_rdata(o_head),
        .i_we   (ram_we),
        .i_waddr(wr_ptr_r),
        .i_wdata(push_data)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        head_vld_r <= 1'b0;
      end else begin
        head_vld_r <= fetch || (head_vld_r && !i_pop);
      end
    end

    assign o_head_vld = head_vld_r;

  end else begin : g_obuf
    // Output buffer of two entries behind the RAM
    logic         inflight_r;
    logic [W-1:0] ram_rdata;
    logic [  1:0] ob_cnt_r;
    logic [W-1:0] ob0_r;
    logic [W-1:0] ob1_r;
    logic [  1:0] ob_keep;
    logic         bypass;
    logic [W-1:0] first_in;

    // Entries of the output buffer that stay after the pop of this cycle.
    assign ob_keep = ob_cnt_r - {1'b0, i_pop};

    // A push goes to the output buffer when nothing older is left in the RAM (the read in
    // flight lands this cycle, in front of it) and the buffer has room after the landing.
    assign bypass  = push && (ram_cnt_r == '0) && ((ob_keep + {1'b0, inflight_r}) < 2'd2);
    assign ram_we  = push && !bypass;

    // Read ahead while the output buffer and the read in flight hold fewer than two entries
    // after this cycle's pop.
    assign fetch   = (ram_cnt_r != '0) && ((ob_keep + {1'b0, inflight_r}) < 2'd2);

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
        inflight_r <= 1'b0;
        ob_cnt_r   <= '0;
      end else begin
        inflight_r <= fetch;
        ob_cnt_r   <= ob_keep + {1'b0, inflight_r} + {1'b0, bypass};
      end
    end

    // Output buffer data: the kept entries, then the landing RAM word, then the bypassed
    // push.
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

  end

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

  if (HEAD_RAM) begin : g_head_ram_check
    a_count_sum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count_r == ram_cnt_r + (AW + 1)'(g_head_ram.head_vld_r))
    else $error("ita_ram_fifo: count does not match the entries held");
    a_head_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_head_ram.head_vld_r && !i_pop |=> g_head_ram.head_vld_r && $stable(
        o_head
    ))
    else $error("ita_ram_fifo: head changed while not popped");
  end else begin : g_obuf_check
    a_count_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (count_r != '0) |-> o_head_vld)
    else $error("ita_ram_fifo: entries counted but no head");
    a_count_sum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count_r == ram_cnt_r + (AW + 1)'(g_obuf.ob_cnt_r) + (AW + 1)'(g_obuf.inflight_r))
    else $error("ita_ram_fifo: count does not match the entries held");
    a_ob_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (g_obuf.ob_cnt_r + {1'b0, g_obuf.inflight_r}) <= 2'd2)
    else $error("ita_ram_fifo: output buffer overrun");
  end

endmodule : ita_ram_fifo
