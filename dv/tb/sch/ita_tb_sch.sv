// ita_tb_sch: testbench top of the egress scheduler ita_sch, alone.
//
// Function: the environment (ita_sch_env) plays the queue manager (occupancy per queue and the
// dequeue response with the frame length, QM_DEQ_LAT cycles after each request), the
// dispatcher (descriptor-slot credits, pause levels) and the table-access master, and checks
// every decision and every table response against the chapter model ita_sch_model.
// Plusargs: +test=smoke|dwrr|spdwrr|shaper|pause|credits|corner|tables|errors|reset|random
//   +seed=N  +cycles=N  +frames=N  +max_cycles=N (watchdog)
// A run ends with "TEST PASSED", or "TEST FAILED" and a non-zero exit; the cycle watchdog
// fails a run that does not end.
module ita_tb_sch;
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_sch_pkg::*;
  import ita_tb_sch_pkg::*;

  logic clk = 1'b0;
  always #0.8 clk = ~clk;  // 625 MHz

  ita_tb_sch_if vif (.clk(clk));

  longint cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;
  assign vif.cyc = cyc;

  ita_sch #(
      .CFG    (CFG),
      .DEQ_LAT(SPEC_DEQ_LAT)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (vif.rst_n),
      .i_q_pkts    (vif.q_pkts[TQ-1:0]),
      .i_deq_rsp   (vif.deq_rsp),
      .i_deq_hold  (vif.deq_hold),
      .i_credit_ret(vif.credit_ret[NP-1:0]),
      .i_pause     (vif.pause[NP-1:0]),
      .o_deq_req   (vif.deq_req),
      .i_ta_req    (vif.ta_req),
      .o_ta_rsp    (vif.ta_rsp)
  );

  ita_sch_env env;
  longint     max_cycles = 20_000_000;

  initial begin
    string test_name;
    int unsigned seed;
    ita_sch_test_base t;
    vif.rst_n = 1'b0;
    vif.q_pkts = '0;
    vif.deq_rsp = '0;
    vif.deq_hold = 1'b0;
    vif.credit_ret = '0;
    vif.pause = '0;
    vif.ta_req = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($urandom(seed));
    $display("ita_tb_sch: test %s, seed %0d, %s: %0d ports x %0d queues", test_name, seed,
             IS_EDGE ? "Edge-switch" : "Lab-min", NP, QPP);
    env = new(vif);
    case (test_name)
      "smoke": begin
        ita_sch_test_smoke c;
        c = new(env);
        t = c;
      end
      "dwrr": begin
        ita_sch_test_dwrr c;
        c = new(env);
        t = c;
      end
      "spdwrr": begin
        ita_sch_test_spdwrr c;
        c = new(env);
        t = c;
      end
      "shaper": begin
        ita_sch_test_shaper c;
        c = new(env);
        t = c;
      end
      "pause": begin
        ita_sch_test_pause c;
        c = new(env);
        t = c;
      end
      "credits": begin
        ita_sch_test_credits c;
        c = new(env);
        t = c;
      end
      "corner": begin
        ita_sch_test_corner c;
        c = new(env);
        t = c;
      end
      "tables": begin
        ita_sch_test_tables c;
        c = new(env);
        t = c;
      end
      "errors": begin
        ita_sch_test_errors c;
        c = new(env);
        t = c;
      end
      "reset": begin
        ita_sch_test_reset c;
        c = new(env);
        t = c;
      end
      "random": begin
        ita_sch_test_random c;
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
      $display("TEST PASSED: %s, %0d decisions checked, %0d table responses checked, %0d cycles",
               test_name, env.n_dec, env.n_ta, cyc);
      $finish;
    end else begin
      $display("TEST FAILED: %s, %0d errors", test_name, env.errors);
      $fatal(1, "test failed");
    end
  end

  // Cycle watchdog.
  always @(posedge clk) begin
    if (cyc > max_cycles) begin
      $display("TEST FAILED: watchdog, %0d cycles", cyc);
      $fatal(1, "watchdog");
    end
  end
endmodule : ita_tb_sch
