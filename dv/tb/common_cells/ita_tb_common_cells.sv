// ita_tb_common_cells: unit tests of the common cells that have no bench of their own:
// ita_skid_buf, ita_ram_fifo (as a queue and as a free list), ita_cdc_handshake, the RAM
// wrappers ita_ram_1p, ita_ram_1r1w and ita_ram_2c, ita_reset_sync and ita_sync_2ff (the
// dual-clock FIFO has its own bench; the arbiter, credit counter and synchronous FIFO are
// also run from their formal wrappers). One test class per cell, chosen by plusarg; the
// other cells stay idle in the same run.
//   +test=skid|ram_fifo|ram_fifo_fill|cdc|rams|sync  +seed=N  +wclk_ps=N +rclk_ps=N
//   (source and destination clock of the handshake synchronizer and of ita_ram_2c)
module ita_tb_common_cells;
  import ita_tb_common_cells_pkg::*;

  localparam int unsigned RF0_AW = 4;  // queue: 16 entries
  localparam int unsigned RF1_AW = 5;  // free list: 32 entries
  localparam int unsigned D_1R1W = 12;  // not a power of two
  localparam logic [3:0] S2_RST = 4'hA;

  int unsigned wclk_ps = 1600;
  int unsigned rclk_ps = 2560;
  logic clk = 1'b0;
  logic wclk = 1'b0;
  logic rclk = 1'b0;

  ita_tb_cc_skid_if #(16) skid (.clk(clk));
  ita_tb_cc_rfifo_if #(12, RF0_AW) rf0 (.clk(clk));
  ita_tb_cc_rfifo_if #(12, RF1_AW) rf1 (.clk(clk));
  ita_tb_cc_cdc_if #(24) cdc (
      .src_clk(wclk),
      .dst_clk(rclk)
  );
  ita_tb_cc_ram_if #(8, 4) ram (
      .clk (clk),
      .wclk(wclk),
      .rclk(rclk)
  );

  always #800 clk = ~clk;  // 625 MHz (1 ps time unit)
  initial begin
    void'($value$plusargs("wclk_ps=%d", wclk_ps));
    #(wclk_ps / 3);
    forever #(wclk_ps / 2) wclk = ~wclk;
  end
  initial begin
    ram.rclk_run = 1'b1;
    void'($value$plusargs("rclk_ps=%d", rclk_ps));
    #(rclk_ps / 7);
    forever begin
      #(rclk_ps / 2);
      if (ram.rclk_run) rclk = ~rclk;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Cells under test
  // ---------------------------------------------------------------------------------------
  ita_skid_buf #(
      .W(16)
  ) u_skid (
      .i_clk  (clk),
      .i_rst_n(skid.rst_n),
      .i_valid(skid.i_valid),
      .o_ready(skid.o_ready),
      .i_data (skid.i_data),
      .o_valid(skid.o_valid),
      .i_ready(skid.i_ready),
      .o_data (skid.o_data)
  );

  ita_ram_fifo #(
      .W   (12),
      .D   (1 << RF0_AW),
      .FILL(1'b0)
  ) u_rf0 (
      .i_clk      (clk),
      .i_rst_n    (rf0.rst_n),
      .i_push     (rf0.push),
      .i_push_data(rf0.push_data),
      .o_head_vld (rf0.head_vld),
      .o_head     (rf0.head),
      .i_pop      (rf0.pop),
      .o_count    (rf0.count),
      .o_init_done(rf0.init_done)
  );

  ita_ram_fifo #(
      .W   (12),
      .D   (1 << RF1_AW),
      .FILL(1'b1)
  ) u_rf1 (
      .i_clk      (clk),
      .i_rst_n    (rf1.rst_n),
      .i_push     (rf1.push),
      .i_push_data(rf1.push_data),
      .o_head_vld (rf1.head_vld),
      .o_head     (rf1.head),
      .i_pop      (rf1.pop),
      .o_count    (rf1.count),
      .o_init_done(rf1.init_done)
  );

  ita_cdc_handshake #(
      .W(24)
  ) u_cdc (
      .i_src_clk  (wclk),
      .i_src_rst_n(cdc.src_rst_n),
      .i_src_vld  (cdc.src_vld),
      .o_src_rdy  (cdc.src_rdy),
      .i_src_data (cdc.src_data),
      .i_dst_clk  (rclk),
      .i_dst_rst_n(cdc.dst_rst_n),
      .o_dst_vld  (cdc.dst_vld),
      .o_dst_data (cdc.dst_data)
  );

  ita_ram_1p #(
      .W(8),
      .D(16)
  ) u_ram_1p (
      .i_clk  (clk),
      .i_ce   (ram.p_ce),
      .i_we   (ram.p_we),
      .i_addr (ram.p_addr),
      .i_wdata(ram.p_wdata),
      .o_rdata(ram.p_rdata)
  );

  ita_ram_1r1w #(
      .W(8),
      .D(D_1R1W)
  ) u_ram_1r1w (
      .i_clk  (clk),
      .i_re   (ram.d_re),
      .i_raddr(ram.d_raddr),
      .o_rdata(ram.d_rdata),
      .i_we   (ram.d_we),
      .i_waddr(ram.d_waddr),
      .i_wdata(ram.d_wdata)
  );

  ita_ram_2c #(
      .W(8),
      .D(16)
  ) u_ram_2c (
      .i_wclk (wclk),
      .i_we   (ram.c_we),
      .i_waddr(ram.c_waddr),
      .i_wdata(ram.c_wdata),
      .i_rclk (rclk),
      .i_re   (ram.c_re),
      .i_raddr(ram.c_raddr),
      .o_rdata(ram.c_rdata)
  );

  ita_reset_sync u_rs (
      .i_clk  (rclk),
      .i_rst_n(ram.rs_in_n),
      .o_rst_n(ram.rs_out_n)
  );

  ita_sync_2ff #(
      .W      (4),
      .RST_VAL(S2_RST)
  ) u_s2 (
      .i_clk  (rclk),
      .i_rst_n(ram.s2_rst_n),
      .i_d    (ram.s2_d),
      .o_q    (ram.s2_q)
  );

  // ---------------------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------------------
  ita_cc_test_base t;
  longint cyc = 0;
  longint max_cycles = 2_000_000;
  always @(posedge clk) cyc <= cyc + 1;

  initial begin
    string test_name;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "skid";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("wclk_ps=%d", wclk_ps));
    void'($value$plusargs("rclk_ps=%d", rclk_ps));
    void'($urandom(seed));
    $display("ita_tb_common_cells: test %s, seed %0d, wclk %0d ps, rclk %0d ps", test_name, seed,
             wclk_ps, rclk_ps);
    // Every cell idle and in reset unless its test drives it
    skid.rst_n = 1'b0;
    skid.i_valid = 1'b0;
    skid.i_ready = 1'b0;
    skid.i_data = '0;
    rf0.rst_n = 1'b0;
    rf0.push = 1'b0;
    rf0.pop = 1'b0;
    rf0.push_data = '0;
    rf1.rst_n = 1'b0;
    rf1.push = 1'b0;
    rf1.pop = 1'b0;
    rf1.push_data = '0;
    cdc.src_rst_n = 1'b0;
    cdc.dst_rst_n = 1'b0;
    cdc.src_vld = 1'b0;
    cdc.src_data = '0;
    ram.p_ce = 1'b0;
    ram.p_we = 1'b0;
    ram.p_addr = '0;
    ram.p_wdata = '0;
    ram.d_re = 1'b0;
    ram.d_we = 1'b0;
    ram.d_raddr = '0;
    ram.d_waddr = '0;
    ram.d_wdata = '0;
    ram.c_we = 1'b0;
    ram.c_re = 1'b0;
    ram.c_waddr = '0;
    ram.c_raddr = '0;
    ram.c_wdata = '0;
    ram.rs_in_n = 1'b0;
    ram.s2_rst_n = 1'b0;
    ram.s2_d = '0;
    case (test_name)
      "skid": begin
        ita_cc_test_skid x;
        x = new(skid);
        t = x;
      end
      "ram_fifo": begin
        ita_cc_test_ram_fifo #(12, RF0_AW, 1'b0) x;
        x = new(rf0);
        t = x;
      end
      "ram_fifo_fill": begin
        ita_cc_test_ram_fifo #(12, RF1_AW, 1'b1) x;
        x = new(rf1);
        t = x;
      end
      "cdc": begin
        ita_cc_test_cdc x;
        x = new(cdc, wclk_ps, rclk_ps);
        t = x;
      end
      "rams": begin
        ita_cc_test_rams x;
        x = new(ram, D_1R1W, wclk_ps, rclk_ps);
        t = x;
      end
      "sync": begin
        ita_cc_test_sync x;
        x = new(ram, rclk_ps, S2_RST);
        t = x;
      end
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $fatal(1);
      end
    endcase
    t.run();
    if (t.passed()) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    wait (cyc > max_cycles);
    $display("TEST FAILED: watchdog at %0d core cycles", cyc);
    $fatal(1);
  end

endmodule : ita_tb_common_cells
