// ita_tb_ctl: unit test bench of the control unit ita_ctl (chapters "Control unit" and
// "Registers").
//
// Function: ita_ctl alone, with an AXI4-Lite master (ita_ctl_axi_drv) in ctrl_clk (200 MHz),
// a table-access responder model (ita_ctl_ta_resp) and interrupt events in core_clk
// (625 MHz), checked against a register model written from the chapter "Registers". The
// bench also checks that o_ts advances by one every core cycle out of reset.
//   +test=regs|ta|irq|random|reset|axi|ts|reset_random|ta_hold  +seed=N  +ops=N (random)
//   +iters=N (ta_hold)
//   +max_cycles=N (watchdog)
module ita_tb_ctl;
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_tb_ctl_pkg::*;

  localparam cfg_t CFG = `ITA_CFG;
  localparam int unsigned NP = CFG.NPORTS;

  logic core_clk = 1'b0;
  logic ctrl_clk = 1'b0;
  initial begin
    #(700);
    forever #(800) core_clk = ~core_clk;  // 625 MHz (1 ps time unit)
  end
  always #(2500) ctrl_clk = ~ctrl_clk;  // 200 MHz

  ita_tb_ctl_axi_if axi (.clk(ctrl_clk));
  ita_tb_ctl_core_if core (.clk(core_clk));

  always @(posedge core_clk) core.cyc <= core.cyc + 1;
  // The answer pulse into the front end (a wire inside ita_ctl between the answer
  // synchronizer and ita_ctl_axi), for the reset test: a response that is OKAY must come with
  // an answer.
  assign axi.rsp_probe = u_dut.rsp_vld_ctrl;
  always @(posedge ctrl_clk) axi.cyc <= axi.cyc + 1;

  logic [NP-1:0] rx_enable;
  logic [NP-1:0] tx_enable;
  len_t [NP-1:0] max_len;
  logic [  31:0] irq_evt;

  // Events: the test's pulses, plus the ones it asks for in the cycle of a clear.
  assign core.irq_clr = u_dut.irq_clr;
  assign irq_evt = core.irq_evt | (core.irq_same_cycle & core.irq_clr);
  always @(posedge core_clk) begin
    if ((core.irq_same_cycle & core.irq_clr) != '0) core.same_cycle_hits++;
  end

  ita_ctl #(
      .CFG(CFG)
  ) u_dut (
      .i_core_clk   (core_clk),
      .i_core_rst_n (core.rst_n),
      .i_ctrl_clk   (ctrl_clk),
      .i_ctrl_rst_n (axi.rst_n),
      .i_axi_awvalid(axi.awvalid),
      .o_axi_awready(axi.awready),
      .i_axi_awaddr (axi.awaddr),
      .i_axi_awprot (3'($urandom)),
      .i_axi_wvalid (axi.wvalid),
      .o_axi_wready (axi.wready),
      .i_axi_wdata  (axi.wdata),
      .i_axi_wstrb  (axi.wstrb),
      .o_axi_bvalid (axi.bvalid),
      .i_axi_bready (axi.bready),
      .o_axi_bresp  (axi.bresp),
      .i_axi_arvalid(axi.arvalid),
      .o_axi_arready(axi.arready),
      .i_axi_araddr (axi.araddr),
      .i_axi_arprot (3'b000),
      .o_axi_rvalid (axi.rvalid),
      .i_axi_rready (axi.rready),
      .o_axi_rdata  (axi.rdata),
      .o_axi_rresp  (axi.rresp),
      .o_irq        (axi.irq),
      .o_ta_req     (core.ta_req),
      .i_ta_rsp     (core.ta_rsp),
      .i_irq_evt    (irq_evt),
      .i_init_done  (core.init_done),
      .o_rx_enable  (rx_enable),
      .o_max_len    (max_len),
      .o_tx_enable  (tx_enable),
      .o_router_mac (core.router_mac),
      .o_ts         (core.ts)
  );

  always_comb begin
    core.rx_enable = '0;
    core.tx_enable = '0;
    core.max_len   = '0;
    for (int p = 0; p < NP; p++) begin
      core.rx_enable[p] = rx_enable[p];
      core.tx_enable[p] = tx_enable[p];
      core.max_len[p]   = max_len[p];
    end
  end

  // Timestamp load (ts test): the counter registers take a value straight away; the wrap flag
  // is set as the counter would have it for that value. This block is a second writer of the
  // registers of ita_ctl_ts (Verilator warns MULTIDRIVEN); it writes only when the test asks.
  logic ts_loaded = 1'b0;
  always @(negedge core_clk) begin
    ts_loaded <= 1'b0;
    if (core.ts_load) begin
      u_dut.u_ts.lo_r   = core.ts_load_val[31:0];
      u_dut.u_ts.hi_r   = core.ts_load_val[63:32];
      u_dut.u_ts.wrap_r = (core.ts_load_val[31:0] == 32'hFFFF_FFFF);
      ts_loaded <= 1'b1;
    end
  end

  // o_ts advances by one every core cycle out of reset, and the 64-bit count (low and high
  // half together) by one too, across the wrap of the low half.
  int unsigned ts_errors = 0;
  logic ts_seen = 1'b0;
  ts_t ts_prev;
  logic [63:0] ts64_prev;
  always @(posedge core_clk) begin
    if (!core.rst_n) begin
      ts_seen <= 1'b0;
    end else begin
      if (ts_seen && !ts_loaded && (core.ts != ts_prev + 1 || u_dut.ts64 != ts64_prev + 1)) begin
        ts_errors++;
        if (ts_errors < 5) begin
          $display("ERROR: o_ts %0d after %0d, 64-bit count %h after %h", core.ts, ts_prev,
                   u_dut.ts64, ts64_prev);
        end
      end
      ts_seen   <= 1'b1;
      ts_prev   <= core.ts;
      ts64_prev <= u_dut.ts64;
    end
  end

  ita_ctl_test_base t;
  longint max_cycles = 3_000_000;

  initial begin
    string test_name;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "regs";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($urandom(seed));
    $display("ita_tb_ctl: test %s, seed %0d, %0d ports", test_name, seed, NP);
    core.cyc = 0;
    axi.cyc = 0;
    core.rst_n = 1'b0;
    axi.rst_n = 1'b0;
    core.irq_evt = '0;
    core.irq_same_cycle = '0;
    core.same_cycle_hits = 0;
    core.init_done = 1'b0;
    core.ta_rsp = '0;
    core.ts_load = 1'b0;
    core.ts_load_val = '0;
    case (test_name)
      "regs": begin
        ita_ctl_test_regs x;
        x = new(axi, core, NP, core_lanes(CFG), CFG.NQUEUES, CFG.NCELLS, CFG.MAX_FRAME_B, CFG.NPDS);
        t = x;
      end
      "ta": begin
        ita_ctl_test_ta x;
        x = new(axi, core, NP, core_lanes(CFG), CFG.NQUEUES, CFG.NCELLS, CFG.MAX_FRAME_B, CFG.NPDS);
        t = x;
      end
      "irq": begin
        ita_ctl_test_irq x;
        x = new(axi, core, NP, core_lanes(CFG), CFG.NQUEUES, CFG.NCELLS, CFG.MAX_FRAME_B, CFG.NPDS);
        t = x;
      end
      "random": begin
        ita_ctl_test_random x;
        x = new(axi, core, NP, core_lanes(CFG), CFG.NQUEUES, CFG.NCELLS, CFG.MAX_FRAME_B, CFG.NPDS);
        t = x;
      end
      "axi": begin
        ita_ctl_test_axi x;
        x = new(axi, core, NP, core_lanes(CFG), CFG.NQUEUES, CFG.NCELLS, CFG.MAX_FRAME_B, CFG.NPDS);
        t = x;
      end
      "ts": begin
        ita_ctl_test_ts x;
        x = new(axi, core, NP, core_lanes(CFG), CFG.NQUEUES, CFG.NCELLS, CFG.MAX_FRAME_B, CFG.NPDS);
        t = x;
      end
      "reset_random": begin
        ita_ctl_test_reset_random x;
        x = new(axi, core, NP, core_lanes(CFG), CFG.NQUEUES, CFG.NCELLS, CFG.MAX_FRAME_B, CFG.NPDS);
        t = x;
      end
      "reset": begin
        ita_ctl_test_reset x;
        x = new(axi, core, NP, core_lanes(CFG), CFG.NQUEUES, CFG.NCELLS, CFG.MAX_FRAME_B, CFG.NPDS);
        t = x;
      end
      "ta_hold": begin
        ita_ctl_test_ta_hold x;
        x = new(axi, core, NP, core_lanes(CFG), CFG.NQUEUES, CFG.NCELLS, CFG.MAX_FRAME_B, CFG.NPDS);
        t = x;
      end
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $fatal(1);
      end
    endcase
    t.drv.idle();
    repeat (5) @(negedge ctrl_clk);
    core.rst_n = 1'b1;
    axi.rst_n  = 1'b1;
    repeat (5) @(negedge ctrl_clk);
    t.run();
    repeat (10) @(negedge ctrl_clk);
    if (ts_errors != 0) t.error($sformatf("%0d o_ts steps other than one", ts_errors));
    if (t.passed()) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    wait (core.cyc > max_cycles);
    $display("TEST FAILED: watchdog at %0d core cycles", core.cyc);
    $fatal(1);
  end

endmodule : ita_tb_ctl
