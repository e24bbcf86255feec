// ita_tb_common_fv: runs the formal wrappers of dv/formal in Verilator.
//
// Function: the properties that SymbiYosys proves (ita_rr_arb_fv, ita_credit_cnt_fv,
// ita_sync_fifo_fv, ita_skid_buf_fv; one clocked expression each) run here as concurrent
// SVA, and the same properties restated with implications and $past (ita_fv_sva_*, bound
// into each wrapper) run beside them. The bench drives each wrapper with random inputs that
// keep the wrappers' input assumptions (Verilator checks an assumption like an assertion, so
// a bench that broke one would fail), with random resets, for +cycles core cycles, for the
// parameter values of the proofs and a few more (arbiter N = 1, 4, 5, 8; credit counter
// MAX = 1, 5, 32; FIFO D = 2, 4, 8; skid buffer W = 4). Any failing property stops the run
// with an assertion error. The bench also checks that the interesting states were reached
// (the arbiters' starvation bound, empty credit counters, full FIFOs and a full skid buffer,
// tracked FIFO entries read), so that the run is not vacuous.
//   +seed=N  +cycles=N
module ita_tb_common_fv;

  localparam int unsigned ARB_N = 5;
  localparam int unsigned ARB4_N = 4;
  localparam int unsigned CC_MAX = 5;
  localparam int unsigned SF_D = 4;
  localparam int unsigned SF_W = 4;
  localparam int unsigned ARB8_N = 8;
  localparam int unsigned CC32_MAX = 32;

  logic clk = 1'b0;
  logic rst_n;
  always #800 clk = ~clk;  // 625 MHz (time unit 1 ps, set by the bench's flags)

  logic [ARB_N-1:0] arb_req;
  logic arb_take;
  logic [ARB4_N-1:0] arb4_req;
  logic arb4_take;
  logic cc_take;
  logic cc_give;
  logic sf_wvalid;
  logic [SF_W-1:0] sf_wdata;
  logic sf_rready;
  logic sf_mark;
  logic arb1_req;
  logic arb1_take;
  logic [ARB8_N-1:0] arb8_req;
  logic arb8_take;
  logic cc1_take;
  logic cc1_give;
  logic cc32_take;
  logic cc32_give;
  logic sf2_wvalid;
  logic sf2_rready;
  logic sf8_wvalid;
  logic sf8_rready;
  logic [7:0] sf8_wdata;
  logic sk_valid;
  logic sk_ready;
  logic [3:0] sk_data;

  ita_rr_arb_fv #(
      .N(ARB_N)
  ) u_arb (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_req  (arb_req),
      .i_take (arb_take)
  );

  ita_rr_arb_fv #(
      .N(ARB4_N)
  ) u_arb4 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_req  (arb4_req),
      .i_take (arb4_take)
  );

  ita_credit_cnt_fv #(
      .MAX(CC_MAX)
  ) u_cc (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_take (cc_take),
      .i_give (cc_give)
  );

  ita_sync_fifo_fv #(
      .W(SF_W),
      .D(SF_D)
  ) u_sf (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_wvalid(sf_wvalid),
      .i_wdata (sf_wdata),
      .i_rready(sf_rready),
      .i_mark  (sf_mark)
  );

  ita_rr_arb_fv #(
      .N(1)
  ) u_arb1 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_req  (arb1_req),
      .i_take (arb1_take)
  );

  ita_rr_arb_fv #(
      .N(ARB8_N)
  ) u_arb8 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_req  (arb8_req),
      .i_take (arb8_take)
  );

  ita_credit_cnt_fv #(
      .MAX(1)
  ) u_cc1 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_take (cc1_take),
      .i_give (cc1_give)
  );

  ita_credit_cnt_fv #(
      .MAX(CC32_MAX)
  ) u_cc32 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_take (cc32_take),
      .i_give (cc32_give)
  );

  ita_sync_fifo_fv #(
      .W(SF_W),
      .D(2)
  ) u_sf2 (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_wvalid(sf2_wvalid),
      .i_wdata (sf_wdata),
      .i_rready(sf2_rready),
      .i_mark  (sf_mark)
  );

  ita_sync_fifo_fv #(
      .W(8),
      .D(8)
  ) u_sf8 (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_wvalid(sf8_wvalid),
      .i_wdata (sf8_wdata),
      .i_rready(sf8_rready),
      .i_mark  (sf_mark)
  );

  ita_skid_buf_fv #(
      .W(4)
  ) u_skid (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(sk_valid),
      .i_data (sk_data),
      .i_ready(sk_ready),
      .i_mark (sf_mark)
  );

  // The restated properties, in every wrapper instance
  bind ita_skid_buf_fv ita_fv_sva_skid_buf #(
      .W(W)
  ) u_sva (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_valid),
      .i_data   (i_data),
      .i_ready  (i_ready),
      .i_o_ready(ready),
      .i_o_valid(valid),
      .i_o_data (data)
  );

  bind ita_credit_cnt_fv ita_fv_sva_credit_cnt #(
      .MAX(MAX),
      .CW (CW)
  ) u_sva (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_take (i_take),
      .i_give (i_give),
      .i_avail(avail),
      .i_count(count)
  );

  bind ita_rr_arb_fv ita_fv_sva_rr_arb #(
      .N (N),
      .IW(IW)
  ) u_sva (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (i_req),
      .i_take   (i_take),
      .i_gnt    (gnt),
      .i_gnt_idx(gnt_idx),
      .i_gnt_vld(gnt_vld)
  );

  bind ita_sync_fifo_fv ita_fv_sva_sync_fifo #(
      .W (W),
      .D (D),
      .AW(AW)
  ) u_sva (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_wvalid(i_wvalid),
      .i_wdata (i_wdata),
      .i_rready(i_rready),
      .i_wready(wready),
      .i_rvalid(rvalid),
      .i_rdata (rdata),
      .i_count (count)
  );

  int unsigned owed1 = 0;
  int unsigned owed32 = 0;
  int unsigned seen_wait8_max = 0;
  int unsigned seen_cc32_empty = 0;
  int unsigned seen_sf8_full = 0;
  int unsigned seen_skid_two = 0;
  int unsigned seen_wait_max = 0;
  int unsigned seen_cc_empty = 0;
  int unsigned seen_sf_full = 0;
  int unsigned seen_sf_pair = 0;
  int unsigned owed = 0;

  // Stimulus: drawn on the falling edge, so every input is stable at the rising edge.
  task automatic drive(int unsigned phase);
    // Requests: persistent sets in long phases, random sets in others.
    if (phase % 2 == 0) begin
      arb_req  = ARB_N'($urandom);
      arb4_req = ARB4_N'($urandom);
    end else begin
      arb_req  = arb_req | ARB_N'($urandom & $urandom);
      arb4_req = arb4_req | ARB4_N'($urandom & $urandom);
    end
    arb_take  = ($urandom % 4) != 0;
    arb4_take = ($urandom % 3) != 0;
    // Credits: take only with a credit available, give only one that is owed.
    cc_take   = (u_cc.avail) && (($urandom % 100) < ((phase % 3 == 0) ? 80 : 40));
    cc_give   = (owed != 0) && (($urandom % 100) < ((phase % 3 == 0) ? 30 : 60));
    // FIFO: rates vary by phase so that it runs full and empty.
    sf_wvalid = ($urandom % 100) < ((phase % 2 == 0) ? 80 : 30);
    sf_rready = ($urandom % 100) < ((phase % 2 == 0) ? 30 : 80);
    sf_wdata  = SF_W'($urandom);
    sf_mark   = ($urandom % 8) == 0;
    // The further instances
    arb1_req  = ($urandom % 3) != 0;
    arb1_take = ($urandom % 2) != 0;
    if (phase % 2 == 0) arb8_req = ARB8_N'($urandom);
    else arb8_req = arb8_req | ARB8_N'($urandom & $urandom);
    arb8_take  = ($urandom % 5) != 0;
    cc1_take   = u_cc1.avail && (($urandom % 100) < 50);
    cc1_give   = (owed1 != 0) && (($urandom % 100) < 50);
    cc32_take  = u_cc32.avail && (($urandom % 100) < ((phase % 3 == 0) ? 90 : 30));
    cc32_give  = (owed32 != 0) && (($urandom % 100) < ((phase % 3 == 0) ? 20 : 70));
    sf2_wvalid = ($urandom % 100) < 60;
    sf2_rready = ($urandom % 100) < 60;
    sf8_wvalid = ($urandom % 100) < ((phase % 2 == 0) ? 85 : 25);
    sf8_rready = ($urandom % 100) < ((phase % 2 == 0) ? 25 : 85);
    sf8_wdata  = 8'($urandom);
    // The skid buffer's producer holds an offered item until it is taken.
    if (!sk_valid || u_skid.ready) begin
      sk_valid = ($urandom % 100) < ((phase % 3 == 0) ? 100 : 60);
      sk_data  = 4'($urandom);
    end
    sk_ready = ($urandom % 100) < ((phase % 3 == 0) ? 100 : (phase % 3 == 1) ? 30 : 70);
  endtask

  initial begin
    int unsigned seed;
    int unsigned cycles;
    int unsigned phase;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 200000;
    void'($urandom(seed));
    $display("ita_tb_common_fv: seed %0d, %0d cycles", seed, cycles);
    rst_n = 1'b0;
    arb_req = '0;
    arb8_req = '0;
    sk_valid = 1'b0;
    arb4_req = '0;
    drive(0);
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    phase = 0;
    for (int unsigned c = 0; c < cycles; c++) begin
      @(negedge clk);
      if (c % 500 == 0) phase++;
      // A reset now and then, a few cycles long, at a random point.
      if (($urandom % 5000) == 0) begin
        rst_n = 1'b0;
        repeat (1 + $urandom % 3) @(negedge clk);
        rst_n  = 1'b1;
        owed   = 0;
        owed1  = 0;
        owed32 = 0;
      end
      drive(phase);
      @(posedge clk);
      if (rst_n) begin
        if (cc_take && !cc_give) owed++;
        if (cc_give && !cc_take) owed--;
        if (cc1_take && !cc1_give) owed1++;
        if (cc1_give && !cc1_take) owed1--;
        if (cc32_take && !cc32_give) owed32++;
        if (cc32_give && !cc32_take) owed32--;
        for (int unsigned i = 0; i < ARB8_N; i++) begin
          if (32'(u_arb8.wait_r[i]) == ARB8_N - 1) seen_wait8_max++;
        end
        if (u_cc32.count == '0) seen_cc32_empty++;
        if (32'(u_sf8.count) == 8) seen_sf8_full++;
        if (u_skid.occ_r == 2'd2) seen_skid_two++;
        for (int unsigned i = 0; i < ARB_N; i++) begin
          if (32'(u_arb.wait_r[i]) == ARB_N - 1) seen_wait_max++;
        end
        if (u_cc.count == '0) seen_cc_empty++;
        if (32'(u_sf.count) == SF_D) seen_sf_full++;
        if (u_sf.t2_done_r && !u_sf.t2_in_r) seen_sf_pair++;
      end
    end
    $display("ita_tb_common_fv: cycles at the arbiter bound %0d, credit counter empty %0d,",
             seen_wait_max, seen_cc_empty);
    $display("ita_tb_common_fv: FIFO full %0d, tracked pair read out %0d", seen_sf_full,
             seen_sf_pair);
    $display("ita_tb_common_fv: N = 8 arbiter at its bound %0d, MAX = 32 counter empty %0d,",
             seen_wait8_max, seen_cc32_empty);
    $display("ita_tb_common_fv: D = 8 FIFO full %0d, skid buffer holding two %0d", seen_sf8_full,
             seen_skid_two);
    if (seen_wait_max == 0 || seen_cc_empty == 0 || seen_sf_full == 0 || seen_sf_pair == 0 ||
        seen_wait8_max == 0 || seen_cc32_empty == 0 || seen_sf8_full == 0 ||
        seen_skid_two == 0) begin
      $display("TEST FAILED: a state of interest was never reached");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    #(64'd1600 * 64'd100_000_000);
    $display("TEST FAILED: watchdog");
    $fatal(1);
  end

endmodule : ita_tb_common_fv
