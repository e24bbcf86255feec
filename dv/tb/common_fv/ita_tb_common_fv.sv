// ita_tb_common_fv: runs the formal wrappers of dv/formal in Verilator.
//
// Function: the properties that SymbiYosys proves (ita_rr_arb_fv, ita_credit_cnt_fv,
// ita_sync_fifo_fv, ita_skid_buf_fv, ita_async_fifo_fv, ita_ram_fifo_fv, ita_ta_front_fv)
// run here as assertions, and the same properties restated with implications and $past
// (ita_fv_sva_*, bound into each wrapper) run beside them. Random inputs keep the wrappers'
// input assumptions (Verilator checks an assumption like an assertion), with random resets,
// for +cycles core cycles: arbiter N = 1, 4, 5, 8; credit counter MAX = 1, 5, 32; FIFO D =
// 2, 4, 8; skid buffer W = 4; dual-clock FIFOs of 4 entries (port to core clock) and of 8
// with commit and rewind (core to control clock), reset now and then; RAM FIFOs of 4 and 8
// entries (fill sweep; head in the RAM's register); front ends in each claim mode. A failing
// property stops the run. The bench also checks that the interesting states were reached
// (arbiter bounds, empty counters, full FIFOs, tracked entries read, claims, direct
// answers), so that the run is not vacuous.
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
  always #1280 pclk = ~pclk;  // 390.625 MHz
  always #2500 cclk = ~cclk;  // 200 MHz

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
  // Dual-clock FIFOs: clocks of the core (625 MHz), a port (390.625 MHz) and control
  // (200 MHz); each side's reset is the bench's, held for several cycles of the slower clock.
  logic pclk = 1'b0;
  logic cclk = 1'b0;
  logic af_rst_n;
  logic af0_wvalid;
  logic [1:0] af0_wdata;
  logic af0_rready;
  logic af1_wvalid;
  logic [3:0] af1_wdata;
  logic af1_commit;
  logic af1_rewind;
  logic af1_rready;
  logic af_mark;
  // RAM FIFOs
  logic rf0_push;
  logic [2:0] rf0_data;
  logic rf0_pop;
  logic rf1_push;
  logic [2:0] rf1_data;
  logic rf1_pop;
  logic rf2_push;
  logic [2:0] rf2_data;
  logic rf2_pop;
  // Table-access front ends
  logic ta_own;
  logic [1:0] ta_tag;
  logic ta_wr;
  logic [1:0] ta_fields;
  logic ta_direct;
  logic ta_direct_err;
  logic [1:0] ta_direct_rdata;
  logic ta_active;
  logic ta_err;
  logic [1:0] ta_s1;
  logic [1:0] ta_rdata;
  logic ta0_serve;
  logic ta1_serve;
  logic ta2_serve;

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


  // Dual-clock FIFO, four entries, port clock to core clock
  ita_async_fifo_fv #(
      .W  (2),
      .AW (2),
      .PKT(1'b0)
  ) u_af0 (
      .i_wclk   (pclk),
      .i_rclk   (clk),
      .i_rst_n  (af_rst_n),
      .i_wvalid (af0_wvalid),
      .i_wdata  (af0_wdata),
      .i_wcommit(1'b0),
      .i_wrewind(1'b0),
      .i_rready (af0_rready),
      .i_mark   (af_mark)
  );

  // Dual-clock FIFO with commit and rewind, eight entries, core clock to control clock
  ita_async_fifo_fv #(
      .W  (4),
      .AW (3),
      .PKT(1'b1)
  ) u_af1 (
      .i_wclk   (clk),
      .i_rclk   (cclk),
      .i_rst_n  (af_rst_n),
      .i_wvalid (af1_wvalid),
      .i_wdata  (af1_wdata),
      .i_wcommit(af1_commit),
      .i_wrewind(af1_rewind),
      .i_rready (af1_rready),
      .i_mark   (af_mark)
  );

  // RAM FIFOs: output buffer, free list with the fill sweep, head in the RAM's register
  ita_ram_fifo_fv #(
      .W       (3),
      .D       (4),
      .FILL    (1'b0),
      .HEAD_RAM(1'b0)
  ) u_rf0 (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_push     (rf0_push),
      .i_push_data(rf0_data),
      .i_pop      (rf0_pop),
      .i_mark     (sf_mark)
  );

  ita_ram_fifo_fv #(
      .W       (3),
      .D       (8),
      .FILL    (1'b1),
      .HEAD_RAM(1'b0)
  ) u_rf1 (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_push     (rf1_push),
      .i_push_data(rf1_data),
      .i_pop      (rf1_pop),
      .i_mark     (sf_mark)
  );

  ita_ram_fifo_fv #(
      .W       (3),
      .D       (4),
      .FILL    (1'b0),
      .HEAD_RAM(1'b1)
  ) u_rf2 (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_push     (rf2_push),
      .i_push_data(rf2_data),
      .i_pop      (rf2_pop),
      .i_mark     (sf_mark)
  );

  // Table-access front ends: pulse claim, level claim with direct answers, direct only
  ita_ta_front_fv #(
      .CLAIM (1),
      .WAIT  (4),
      .DIRECT(1'b0)
  ) u_ta0 (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_own         (ta_own),
      .i_tag         (ta_tag),
      .i_wr          (ta_wr),
      .i_fields      (ta_fields),
      .i_direct      (1'b0),             // ignored without DIRECT (the cell asserts it is low)
      .i_direct_err  (ta_direct_err),
      .i_direct_rdata(ta_direct_rdata),
      .i_active      (ta_active),
      .i_serve       (ta0_serve),
      .i_err         (ta_err),
      .i_s1_fields   (ta_s1),
      .i_rdata       (ta_rdata)
  );

  ita_ta_front_fv #(
      .CLAIM (2),
      .WAIT  (16),
      .DIRECT(1'b1)
  ) u_ta1 (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_own         (ta_own),
      .i_tag         (ta_tag),
      .i_wr          (ta_wr),
      .i_fields      (ta_fields),
      .i_direct      (ta_direct),
      .i_direct_err  (ta_direct_err),
      .i_direct_rdata(ta_direct_rdata),
      .i_active      (ta_active),
      .i_serve       (ta1_serve),
      .i_err         (ta_err),
      .i_s1_fields   (ta_s1),
      .i_rdata       (ta_rdata)
  );

  ita_ta_front_fv #(
      .CLAIM (0),
      .WAIT  (4),
      .DIRECT(1'b1)
  ) u_ta2 (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_own         (ta_own),
      .i_tag         (ta_tag),
      .i_wr          (ta_wr),
      .i_fields      (ta_fields),
      .i_direct      (ta_direct),
      .i_direct_err  (ta_direct_err),
      .i_direct_rdata(ta_direct_rdata),
      .i_active      (ta_active),
      .i_serve       (ta2_serve),
      .i_err         (ta_err),
      .i_s1_fields   (ta_s1),
      .i_rdata       (ta_rdata)
  );

  bind ita_async_fifo_fv ita_fv_sva_async_fifo #(
      .W  (W),
      .AW (AW),
      .PKT(PKT),
      .CW (CW)
  ) u_sva (
      .i_wclk  (i_wclk),
      .i_rclk  (i_rclk),
      .i_rst_n (i_rst_n),
      .i_check (check),
      .i_wr    (wr),
      .i_wdata (i_wdata),
      .i_commit(commit),
      .i_rewind(rewind),
      .i_pop   (pop),
      .i_rd    (rd),
      .i_rvalid(rvalid),
      .i_rdata (rdata),
      .i_wfree (wfree),
      .i_rlevel(rlevel),
      .i_occ   (occ),
      .i_spec  (spec_r)
  );

  bind ita_ram_fifo_fv ita_fv_sva_ram_fifo #(
      .W       (W),
      .D       (D),
      .FILL    (FILL),
      .HEAD_RAM(HEAD_RAM),
      .AW      (AW)
  ) u_sva (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (push),
      .i_push_data(push_data),
      .i_pop      (i_pop),
      .i_head_vld (head_vld),
      .i_head     (head),
      .i_count    (count),
      .i_init_done(init_done)
  );

  bind ita_ta_front_fv ita_fv_sva_ta_front #(
      .TGW   (TGW),
      .FW    (FW),
      .RW    (RW),
      .CLAIM (CLAIM),
      .DIRECT(DIRECT)
  ) u_sva (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_own       (i_own),
      .i_direct    (direct),
      .i_tag       (i_tag),
      .i_wr        (i_wr),
      .i_fields    (i_fields),
      .i_direct_err(i_direct_err),
      .i_serve     (i_serve),
      .i_err       (i_err),
      .i_waiting   (waiting),
      .i_rdata     (i_rdata),
      .i_pend      (pend),
      .i_o_wr      (wr),
      .i_o_fields  (fields),
      .i_cap_tag   (m_tag_r),
      .i_cap_wr    (m_wr_r),
      .i_claim     (claim),
      .i_rsp_vld   (rsp_vld),
      .i_rsp_tag   (rsp_tag),
      .i_rsp_err   (rsp_err),
      .i_rsp_rdata (rsp_rdata)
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
  int unsigned seen_af0_full = 0;
  int unsigned seen_af1_full = 0;
  int unsigned seen_af_mark = 0;
  int unsigned seen_rf1_full = 0;
  int unsigned seen_rf2_full = 0;
  int unsigned seen_ta0_claim = 0;
  int unsigned seen_ta1_claim = 0;
  int unsigned seen_ta2_rsp = 0;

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
    // Core-clock sides of the dual-clock FIFOs
    af0_rready = ($urandom % 100) < ((phase % 2 == 0) ? 20 : 90);
    af1_wvalid = ($urandom % 100) < ((phase % 2 == 0) ? 70 : 20);
    af1_wdata = 4'($urandom);
    af1_commit = ($urandom % 4) == 0;
    af1_rewind = ($urandom % 16) == 0;
    af_mark = ($urandom % 6) == 0;
    // RAM FIFOs: pops only with a head, pushes only with room, none in the fill sweep.
    rf0_pop = u_rf0.head_vld && (($urandom % 100) < ((phase % 2 == 0) ? 30 : 80));
    rf0_push = ((32'(u_rf0.count) < 4) || rf0_pop) && (($urandom % 100) < 60);
    rf0_data = 3'($urandom);
    rf1_pop = u_rf1.head_vld && (($urandom % 100) < ((phase % 2 == 0) ? 20 : 85));
    rf1_push = u_rf1.init_done && ((32'(u_rf1.count) < 8) || rf1_pop) &&
        (($urandom % 100) < ((phase % 2 == 0) ? 40 : 80));
    rf1_data = 3'($urandom);
    rf2_pop = u_rf2.head_vld && (($urandom % 100) < ((phase % 2 == 0) ? 30 : 90));
    rf2_push = ((32'(u_rf2.count) < 4) || rf2_pop) && (($urandom % 100) < 70);
    rf2_data = 3'($urandom);
    // Table-access front ends: a serve only while pending; no direct request in the cycle
    // after a serve.
    ta_own = ($urandom % 100) < ((phase % 3 == 0) ? 3 : 15);
    ta_tag = 2'($urandom);
    ta_wr = $urandom % 2;
    ta_fields = 2'($urandom);
    ta_direct = (($urandom % 2) == 0) && !u_ta1.x1_vld_r && !u_ta2.x1_vld_r;
    ta_direct_err = ($urandom % 4) == 0;
    ta_direct_rdata = 2'($urandom);
    ta_active = ($urandom % 10) != 0;
    ta_err = ($urandom % 5) == 0;
    ta_s1 = 2'($urandom);
    ta_rdata = 2'($urandom);
    ta0_serve = u_ta0.m_pend_r && (($urandom % 100) < ((phase % 3 == 0) ? 2 : 30));
    ta1_serve = u_ta1.m_pend_r && (($urandom % 100) < ((phase % 3 == 0) ? 2 : 30));
    ta2_serve = 1'b0;
  endtask

  // Port-clock and control-clock sides of the dual-clock FIFOs, drawn at their clocks'
  // falling edges.
  always @(negedge pclk) begin
    af0_wvalid <= ($urandom % 100) < 60;
    af0_wdata  <= 2'($urandom);
  end

  always @(negedge cclk) begin
    af1_rready <= ($urandom % 100) < 50;
  end

  // Their reset: at the start and now and then, 20 to 40 ns long (four to eight cycles of
  // the control clock).
  initial begin
    af_rst_n = 1'b0;
    #30000;
    af_rst_n = 1'b1;
    forever begin
      #(64'd1000000 + 64'($urandom % 2000000));
      af_rst_n = 1'b0;
      #(64'd20000 + 64'($urandom % 20000));
      af_rst_n = 1'b1;
    end
  end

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
    // Nothing offered to the cells whose rules read their state until reset has set it.
    {rf0_push, rf0_pop, rf1_push, rf1_pop, rf2_push, rf2_pop} = '0;
    {ta_own, ta_direct, ta0_serve, ta1_serve} = '0;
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
        if (u_af0.wfull) seen_af0_full++;
        if (u_af1.wfull) seen_af1_full++;
        if (u_af0.mark_out_r && u_af1.mark_out_r) seen_af_mark++;
        if (32'(u_rf1.count) == 8) seen_rf1_full++;
        if (32'(u_rf2.count) == 4) seen_rf2_full++;
        if (u_ta0.claim) seen_ta0_claim++;
        if (u_ta1.claim) seen_ta1_claim++;
        if (u_ta2.rsp_vld) seen_ta2_rsp++;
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
    $display("ita_tb_common_fv: dual-clock FIFOs full %0d and %0d, marks read out %0d,",
             seen_af0_full, seen_af1_full, seen_af_mark);
    $display("ita_tb_common_fv: RAM FIFOs full %0d and %0d, front-end claims %0d and %0d,",
             seen_rf1_full, seen_rf2_full, seen_ta0_claim, seen_ta1_claim);
    $display("ita_tb_common_fv: direct answers %0d", seen_ta2_rsp);
    if (seen_wait_max == 0 || seen_cc_empty == 0 || seen_sf_full == 0 || seen_sf_pair == 0 ||
        seen_wait8_max == 0 || seen_cc32_empty == 0 || seen_sf8_full == 0 ||
        seen_skid_two == 0 || seen_af0_full == 0 || seen_af1_full == 0 || seen_af_mark == 0 ||
        seen_rf1_full == 0 || seen_rf2_full == 0 || seen_ta0_claim == 0 ||
        seen_ta1_claim == 0 || seen_ta2_rsp == 0) begin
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
