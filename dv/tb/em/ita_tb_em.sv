// ita_tb_em: testbench top of the exact-match engine ita_em, alone.
//
// Function: the bench drives the lookups (destination and source key, ingress port, learn
// enable), the table-access bus (the bench acts as CTL) and the reset, and checks every
// output (results, table-access answers, stall, maintenance events and interrupts) against
// the model of ita_em_env. The test is chosen by plusargs:
//   +test=smoke|capacity|raw|order|hash|reset|learn|notify|age   +seed=N
//   +stall_delay=N (stall to idle slot) +ops=N (capacity) +trials=N (raw) +keys=N
//   +sets=MASK (hash) +resets=N (reset) +learns=N (learn) +em_trace (a line per learn slot)
//   +max_cycles=N (watchdog)
// A run ends with "TEST PASSED", or "TEST FAILED" and a non-zero exit; the cycle watchdog
// fails a run that does not end.
module ita_tb_em;
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_em_pkg::*;
  import ita_tb_em_pkg::*;

  localparam cfg_t CFG = `ITA_CFG;
  localparam bit IS_EDGE = (CFG == CFG_EDGE);

  logic clk = 1'b0;
  always #0.8 clk = ~clk;  // 625 MHz

  ita_tb_em_if vif (.clk(clk));

  longint cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  ita_em #(
      .CFG(CFG)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (vif.rst_n),
      // lookups
      .i_lkp_vld       (vif.lkp_vld),
      .i_lkp_dkey      (vif.lkp_dkey),
      .i_lkp_skey      (vif.lkp_skey),
      .i_lkp_learn     (vif.lkp_learn),
      .o_res_vld       (vif.res_vld),
      .o_res_dst       (vif.res_dst),
      .o_res_src       (vif.res_src),
      // table access
      .i_ta_req        (vif.ta_req),
      .o_ta_rsp        (vif.ta_rsp),
      .o_ta_stall      (vif.ta_stall),
      // learning and aging
      .i_lkp_port      (vif.lkp_port),
      .o_evt_em        (vif.evt_em),
      .o_irq_learn_fail(vif.irq_learn_fail),
      .o_irq_learn_ntf (vif.irq_learn_ntf),
      .o_irq_age_out   (vif.irq_age_out),
      // init sweep
      .o_init_done     (vif.init_done)
  );

  ita_em_env   env;
  int unsigned max_cycles = 2_000_000;

  initial begin
    string test_name;
    int unsigned seed;
    int unsigned sd;
    ita_em_test_base t;
    vif.rst_n = 1'b0;
    vif.lkp_vld = 1'b0;
    vif.lkp_dkey = '0;
    vif.lkp_skey = '0;
    vif.lkp_learn = 1'b0;
    vif.ta_req = '0;
    vif.lkp_port = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("stall_delay=%d", sd)) sd = 3;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($urandom(seed));
    $display("ita_tb_em: test %s, seed %0d, %s: 2 x %0d buckets x 4 ways + %0d CAM slots",
             test_name, seed, IS_EDGE ? "Edge-switch" : "Lab-min", CFG.MAC_BUCKETS, CFG.MAC_CAM);
    env = new(vif, CFG.MAC_BUCKETS, CFG.MAC_CAM, CFG.NPORTS, CFG.NGROUPS);
    env.stall_delay = (sd == 0) ? 1 : sd;
    case (test_name)
      "smoke": begin
        ita_em_test_smoke c;
        c = new(env);
        t = c;
      end
      "capacity": begin
        ita_em_test_capacity c;
        c = new(env);
        t = c;
      end
      "raw": begin
        ita_em_test_raw c;
        c = new(env);
        t = c;
      end
      "hash": begin
        ita_em_test_hash c;
        c = new(env);
        t = c;
      end
      "reset": begin
        ita_em_test_reset c;
        c = new(env);
        t = c;
      end
      "order": begin
        ita_em_test_order c;
        c = new(env);
        t = c;
      end
      "learn": begin
        ita_em_test_learn c;
        c = new(env);
        t = c;
      end
      "notify": begin
        ita_em_test_notify c;
        c = new(env);
        t = c;
      end
      "age": begin
        ita_em_test_age c;
        c = new(env);
        t = c;
      end
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $fatal(1, "unknown test");
      end
    endcase
    t.run();
    if (env.errors == 0) begin
      $display("TEST PASSED: %s, %0d lookups compared, %0d cycles", test_name, env.n_checked, cyc);
      $finish;
    end else begin
      $display("TEST FAILED: %s, %0d errors", test_name, env.errors);
      $fatal(1, "test failed");
    end
  end

  // Cycle watchdog.
  always @(posedge clk) begin
    if (cyc > longint'(max_cycles)) begin
      $display("TEST FAILED: watchdog, %0d cycles", cyc);
      $fatal(1, "watchdog");
    end
  end
endmodule : ita_tb_em
