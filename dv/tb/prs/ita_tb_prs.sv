// ita_tb_prs: testbench top of the header parser ita_prs.
//
// Function: drives ita_prs directly with the core-bus protocol and checks its word output
// and parse results (see ita_prs_env). The test is chosen by plusargs:
//   +test=corpus|random|collide|backpressure|reset|latency|rate|coll_stage   +seed=N
//   +frames=N (coll_stage: frame pairs per stage)
//   +corpus=<file> (default tests/cases/prs_corpus.txt)   +max_cycles=N (watchdog)
// A run ends with "TEST PASSED", or "TEST FAILED" (then $finish, so that its coverage data
// are written; the run script fails it on that line); the cycle watchdog fails a run that
// does not end ($fatal).
module ita_tb_prs;
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_dv_pkg::*;
  import ita_tb_prs_pkg::*;

  localparam cfg_t CFG = `ITA_CFG;
  localparam int unsigned NBYTES = core_bytes(CFG);
  localparam bit IS_EDGE = (CFG == CFG_EDGE);

  logic clk = 1'b0;
  always #0.8 clk = ~clk;  // 625 MHz

  ita_core_bus_if vin (.clk(clk));
  ita_core_bus_if vout (.clk(clk));
  ita_prs_res_if vres (.clk(clk));
  ita_tb_prs_rst_if vrst (.clk(clk));
  ita_tb_prs_probe_if vprb (.clk(clk));

  longint cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;
  assign vin.cyc  = cyc;
  assign vout.cyc = cyc;

  // Upper bytes of the wide testbench bus are unused in a narrower configuration.
  logic [CFG.CORE_W-1:0] dut_o_data;
  assign vout.data = {{(8 * MAX_CORE_B - CFG.CORE_W) {1'b0}}, dut_o_data};

  ita_prs #(
      .CFG(CFG)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (vrst.rst_n),
      // core bus from the aggregator
      .i_vld          (vin.vld),
      .o_rdy          (vin.rdy),
      .i_data         (vin.data[CFG.CORE_W-1:0]),
      .i_ctl          (vin.ctl),
      // words to the buffer manager
      .o_vld          (vout.vld),
      .i_rdy          (vout.rdy),
      .o_data         (dut_o_data),
      .o_ctl          (vout.ctl),
      // parse results and descriptor credits
      .i_res_credit   (vres.res_credit),
      .i_res_hold     (vres.res_hold),
      .o_res_vld      (vres.res_vld),
      .o_res          (vres.res),
      .o_irq_malformed(vres.irq_malformed)
  );

  // Probe: the stages' same-type collision outputs (the chapter's stage interface, o_coll).
  assign vprb.coll = u_dut.coll;

  ita_prs_env  env;
  int unsigned max_cycles = 3_000_000;

  initial begin
    string test_name;
    string corpus;
    int unsigned seed;
    int unsigned frames;
    ita_prs_test_base t;
    if (!$value$plusargs("test=%s", test_name)) test_name = "corpus";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("frames=%d", frames)) frames = 2000;
    if (!$value$plusargs("corpus=%s", corpus)) corpus = "tests/cases/prs_corpus.txt";
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($urandom(seed));
    $display("ita_tb_prs: test %s, seed %0d, %0d-bit core, %s", test_name, seed, CFG.CORE_W,
             IS_EDGE ? "Edge-switch" : "Lab-min");
    env = new(vin, vout, vres, vrst, vprb, NBYTES, IS_EDGE);
    vrst.rst_n = 1'b0;
    env.start();
    repeat (10) @(posedge clk);
    vrst.rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    case (test_name)
      "corpus": begin
        ita_prs_test_corpus c;
        c = new(env, CFG.NPORTS, corpus);
        t = c;
      end
      "random": begin
        ita_prs_test_random c;
        c = new(env, frames, CFG.NPORTS);
        t = c;
      end
      "collide": begin
        ita_prs_test_collide c;
        c = new(env, frames, CFG.NPORTS);
        t = c;
      end
      "backpressure": begin
        ita_prs_test_backpressure c;
        c = new(env, frames, CFG.NPORTS);
        t = c;
      end
      "reset": begin
        ita_prs_test_reset c;
        c = new(env, frames, CFG.NPORTS);
        t = c;
      end
      "latency": begin
        ita_prs_test_latency c;
        c = new(env, CFG.NPORTS);
        t = c;
      end
      "rate": begin
        ita_prs_test_rate c;
        c = new(env, frames, CFG.NPORTS);
        t = c;
      end
      "coll_stage": begin
        ita_prs_test_coll_stage c;
        c = new(env, frames, CFG.NPORTS);
        t = c;
      end
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $fatal(1, "unknown test");
      end
    endcase
    t.run(20000);
    if (test_name == "collide" && IS_EDGE) begin
      t.require(env.cov.n_coll_bp >= 20, $sformatf(
                "only %0d same-type collisions under back-pressure", env.cov.n_coll_bp));
      // the pinned Ethernet / IPv6 / extension-header pairs
      t.require(env.cov.n_coll_bp_stage[6] >= 20, $sformatf(
                "only %0d first-extension-header collisions under back-pressure",
                env.cov.n_coll_bp_stage[6]
                ));
    end
    if (test_name == "collide" && !IS_EDGE) begin
      t.require(env.cov.n_coll == 0, "a same-type collision counted on a 128-bit word");
    end
    if (test_name == "random" || test_name == "backpressure" || test_name == "collide" ||
        test_name == "coll_stage") begin
      t.require(env.n_hold_wait > 0, "the result hold never met a frame in flight");
    end
    if (test_name == "backpressure") begin
      t.require(env.n_no_credit > 0, "the parser never ran out of credits");
      t.require(env.drv.n_stall > 0, "the input never stalled");
    end
    if (test_name == "corpus") begin
      t.require(env.cov.stacks_all_lanes(env.lanes) >= 100,
                "fewer than 100 header stacks seen at every start lane");
    end
    t.require(env.sb.n_results > 0, "no result checked");
    if (env.sb.errors == 0) begin
      $display("TEST PASSED: %s, %0d frames checked, %0d cycles", test_name, env.sb.n_results, cyc);
      $finish;
    end else begin
      // $finish, not $fatal: the run's coverage data are written at $finish also for a run
      // that fails (dv/run_test.sh fails a run on the TEST FAILED line)
      $display("TEST FAILED: %s, %0d errors", test_name, env.sb.errors);
      $finish;
    end
  end

  // Cycle watchdog.
  always @(posedge clk) begin
    if (cyc > longint'(max_cycles)) begin
      $display("TEST FAILED: watchdog, %0d cycles", cyc);
      $fatal(1, "watchdog");
    end
  end
endmodule : ita_tb_prs
