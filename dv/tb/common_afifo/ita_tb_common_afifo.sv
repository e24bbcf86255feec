// ita_tb_common_afifo: unit test of the dual-clock FIFO ita_async_fifo.
//
// Function: a writer in i_wclk and a reader in i_rclk with random valid and ready rates
// (phases that run the FIFO full and empty), in PKT mode random commits (also with the last
// write) and rewinds (also with a write in the same cycle), and random resets of either side
// or both at random times under traffic. A scoreboard (ita_afifo_sb) holds the model: the
// committed entries in write order. Checks, from the cell's contract:
//   - every entry committed after a reset is read exactly once, in order, with its data;
//   - an entry written before a reset is never read more than 1.5 read cycles after the
//     reset was asserted (the FIFO comes out of reset empty); no entry is read that was
//     rewound or never written;
//   - o_wfree never reports more free entries than the writer's count allows, o_wfull is
//     o_wfree == 0, o_rlevel never reports more entries than are committed and unread, and
//     o_rvalid implies o_rlevel >= 1 (the counts are conservative, never optimistic);
//   - after the writer stops, everything drains, and o_wfree returns to the depth.
// The writer stops just before a reset is asserted and idles until 3 cycles of each clock
// after its release, or with +through keeps writing; the reader keeps its random ready
// throughout.
// Parameters AW and PKT are set per testbench name (tb.mk, -G); clocks and resets by plusargs:
//   +seed=N +writes=N +wclk_ps=N +rclk_ps=N +resets=N (reset events)
//   +rst_min=N +rst_max=N (reset length in cycles of the slower clock, default 2 to 6; the
//   cell's header requires at least 2)
//   +fill: the writer is limited by o_wfree alone (else also by 2**AW unread entries)
//   +through: the writer keeps writing (and committing, rewinding) through reset windows;
//   what it writes in a window may be lost, the rest must arrive
module ita_tb_common_afifo #(
    parameter int unsigned AW  = 4,
    parameter bit          PKT = 1'b0
);
  import ita_tb_common_afifo_pkg::*;

  localparam int unsigned W = 40;
  localparam int unsigned DEPTH = 1 << AW;

  // -----------------------------------------------------------------------------------------
  // Clocks (time unit 1 ps) and resets
  // -----------------------------------------------------------------------------------------
  int unsigned wclk_ps = 1600;
  int unsigned rclk_ps = 2560;
  logic wclk = 1'b0;
  logic rclk = 1'b0;
  logic wrst_n;
  logic rrst_n;

  initial begin
    void'($value$plusargs("wclk_ps=%d", wclk_ps));
    void'($value$plusargs("rclk_ps=%d", rclk_ps));
    #(wclk_ps / 3);
    forever #(wclk_ps / 2) wclk = ~wclk;
  end
  initial begin
    void'($value$plusargs("rclk_ps=%d", rclk_ps));
    #(rclk_ps / 5);
    forever #(rclk_ps / 2) rclk = ~rclk;
  end

  // -----------------------------------------------------------------------------------------
  // DUT
  // -----------------------------------------------------------------------------------------
  logic         wvalid;
  logic [W-1:0] wdata;
  logic         wfull;
  logic [ AW:0] wfree;
  logic         wcommit;
  logic         wrewind;
  logic         rvalid;
  logic [W-1:0] rdata;
  logic         rready;
  logic [ AW:0] rlevel;

  ita_async_fifo #(
      .W  (W),
      .AW (AW),
      .PKT(PKT)
  ) u_dut (
      .i_wclk   (wclk),
      .i_wrst_n (wrst_n),
      .i_wvalid (wvalid),
      .i_wdata  (wdata),
      .o_wfull  (wfull),
      .o_wfree  (wfree),
      .i_wcommit(wcommit),
      .i_wrewind(wrewind),
      .i_rclk   (rclk),
      .i_rrst_n (rrst_n),
      .o_rvalid (rvalid),
      .o_rdata  (rdata),
      .i_rready (rready),
      .o_rlevel (rlevel)
  );

  ita_afifo_sb sb;

  // -----------------------------------------------------------------------------------------
  // Reset controller: the window runs from an assertion until 3 cycles of each clock after
  // the last release; the writer idles in it.
  // -----------------------------------------------------------------------------------------
  bit          in_window = 1'b1;
  int unsigned resets = 0;
  // Reset lengths in cycles of the slower clock: the cell's header requires at least two.
  int unsigned rst_max = 6;
  int unsigned rst_min = 2;
  int unsigned writes = 20000;
  bit          writer_done = 1'b0;
  bit          fill = 1'b0;
  bit          through = 1'b0;  // the writer keeps writing through reset windows

  // Cycles of a clock of period own_ps that last at least n cycles of the slower clock.
  function automatic int unsigned own_cycles(int unsigned n, int unsigned own_ps);
    int unsigned slow_ps;
    slow_ps = (wclk_ps > rclk_ps) ? wclk_ps : rclk_ps;
    return (n * slow_ps + own_ps - 1) / own_ps;
  endfunction

  task automatic reset_event(bit do_w, bit do_r);
    int unsigned nw;
    int unsigned nr;
    nw = own_cycles(rst_min + $urandom % (rst_max - rst_min + 1), wclk_ps);
    nr = own_cycles(rst_min + $urandom % (rst_max - rst_min + 1), rclk_ps);
    // The writer stops first (its last write and commit land before the reset), unless it
    // writes through (+through): then what it writes in the window may be lost.
    in_window = 1'b1;
    repeat (2) @(posedge wclk);
    fork
      if (do_w) begin
        @(posedge wclk);
        wrst_n <= 1'b0;
        sb.reset_event($time);
        repeat (nw) @(posedge wclk);
        wrst_n <= 1'b1;
      end
      if (do_r) begin
        @(posedge rclk);
        rrst_n <= 1'b0;
        sb.reset_event($time);
        repeat (nr) @(posedge rclk);
        rrst_n <= 1'b1;
      end
    join
    repeat (3) @(posedge wclk);
    repeat (3) @(posedge rclk);
    sb.window_end();
    in_window = 1'b0;
  endtask

  // -----------------------------------------------------------------------------------------
  // Writer (i_wclk): decisions at the edge from the values before it, applied after it
  // -----------------------------------------------------------------------------------------
  int unsigned w_rate = 70;
  int unsigned r_rate = 70;
  int unsigned w_count = 0;
  int unsigned pending = 0;  // PKT: entries written since the last commit or rewind

  always @(posedge wclk) begin
    bit wrote;
    bit may_write;
    int unsigned free_after;
    // The handshake of this edge, as the FIFO sees it
    wrote = wvalid && !wfull && wrst_n;
    if (wrst_n && !in_window) begin
      sb.check_wfree(wfree, wfull, $time);
      if (wfull || sb.held() >= DEPTH) sb.n_full++;
    end
    if (wrst_n) begin
      sb.write_edge(wrote, wdata, PKT && wcommit, PKT && wrewind, $time, in_window);
    end
    if (wrote) w_count++;
    if (PKT) begin
      if (wrewind && wrst_n) pending = 0;
      else if (wcommit && wrst_n) pending = 0;
      else if (wrote) pending++;
    end
    // Next cycle: write only with a free entry left after this edge's write
    free_after = 32'(wfree) - 32'(wrote);
    // Without +fill the writer also keeps at most 2**AW entries written and not yet read (the
    // capacity the header states); with +fill only o_wfree limits it.
    may_write = (!in_window || through) && !writer_done && (w_count < writes) &&
        (free_after >= 1) && (fill || (sb.held() < DEPTH));
    wvalid  <= may_write && (($urandom % 100) < w_rate);
    wdata   <= {8'($urandom), 32'(w_count + 1)};
    wcommit <= 1'b0;
    wrewind <= 1'b0;
    if (PKT && (!in_window || through) && (pending > 0 || may_write)) begin
      int unsigned r;
      r = $urandom % 100;
      // Commit more often when the FIFO is full of uncommitted entries, so it moves on.
      if (r < ((free_after == 0) ? 60 : 12)) wcommit <= 1'b1;
      else if (r < ((free_after == 0) ? 75 : 16)) wrewind <= 1'b1;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Reader (i_rclk)
  // -----------------------------------------------------------------------------------------
  int unsigned r_count = 0;

  always @(posedge rclk) begin
    if (rrst_n) begin
      sb.check_rlevel(rlevel, rvalid, in_window, $time);
      if (rvalid && rready) begin
        sb.read_edge(rdata, $time);
        r_count++;
      end
    end
    rready <= ($urandom % 100) < r_rate;
  end

  // -----------------------------------------------------------------------------------------
  // Test sequence
  // -----------------------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("writes=%d", writes));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("rst_max=%d", rst_max));
    void'($value$plusargs("rst_min=%d", rst_min));
    fill = $test$plusargs("fill");
    through = $test$plusargs("through");
    void'($urandom(seed));
    void'($value$plusargs("wclk_ps=%d", wclk_ps));
    void'($value$plusargs("rclk_ps=%d", rclk_ps));
    sb = new(DEPTH, 64'(3 * rclk_ps / 2));
    sb.set_pkt(PKT);
    $display("ita_tb_common_afifo: AW %0d PKT %0d, wclk %0d ps, rclk %0d ps, %0d writes,", AW, PKT,
             wclk_ps, rclk_ps, writes);
    begin
      string lim;
      lim = "o_wfree and 2**AW unread";
      if (fill) lim = "o_wfree";
      if (through) lim = {lim, ", writes through resets"};
      $display("ita_tb_common_afifo: %0d resets of %0d to %0d slow-clock cycles, writer limit %s",
               resets, rst_min, rst_max, lim);
    end
    wrst_n  = 1'b0;
    rrst_n  = 1'b0;
    wvalid  = 1'b0;
    wcommit = 1'b0;
    wrewind = 1'b0;
    rready  = 1'b0;
    repeat (4) @(posedge wclk);
    repeat (4) @(posedge rclk);
    wrst_n <= 1'b1;
    rrst_n <= 1'b1;
    repeat (3) @(posedge wclk);
    repeat (3) @(posedge rclk);
    in_window = 1'b0;
    fork
      // Rate phases: each side fast or slow for a while
      begin
        while (!writer_done) begin
          w_rate = ($urandom % 3 == 0) ? 20 + $urandom % 30 : 60 + $urandom % 41;
          r_rate = ($urandom % 3 == 0) ? 20 + $urandom % 30 : 60 + $urandom % 41;
          if ($urandom % 6 == 0) r_rate = 0;  // the reader stalls: the FIFO runs full
          repeat (50 + $urandom % 400) @(posedge wclk);
        end
      end
      // Reset events, spread over the run
      begin
        for (int unsigned i = 0; i < resets; i++) begin
          int unsigned kind;
          repeat (writes / (resets + 1) + $urandom % 200) @(posedge wclk);
          kind = $urandom % 3;
          reset_event(kind != 1, kind != 0);
        end
      end
      // End of writing
      begin
        wait (w_count >= writes);
        writer_done = 1'b1;
      end
    join
    // Drain: commit what is pending (PKT), then wait until every entry has been read.
    @(posedge wclk);
    if (PKT) begin
      wcommit <= 1'b1;
      @(posedge wclk);
      wcommit <= 1'b0;
    end
    r_rate = 100;
    for (int unsigned i = 0; i < 20000 && !sb.empty(); i++) @(posedge rclk);
    repeat (10) @(posedge wclk);
    repeat (10) @(posedge rclk);
    sb.final_check(wfree, rlevel, rvalid);
    $display("ita_tb_common_afifo: %0d written, %0d read", w_count, r_count);
    sb.report();
    $finish;
  end

  initial begin
    #(64'd2_000_000_000);
    $display("TEST FAILED: watchdog");
    $fatal(1);
  end

endmodule : ita_tb_common_afifo
