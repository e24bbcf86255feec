// ita_tb_lpm: testbench top of the prefix-match engine ita_lpm, alone.
//
// Function: the bench drives one lookup key per cycle (the resolver's role, honouring
// o_ta_stall as the top's result hold does), the table-access bus (CTL's role, through a
// route programmer that follows the chapter's trie construction rules) and the reset, and
// checks every output against an independent longest-prefix model (ita_lpm_env). The test is
// chosen by plusargs:
//   +test=capacity|update|drain|stall|errors|reset   +seed=N
//   +updates=N (update) +writes=N (stall) +resets=N (reset) +max_cycles=N (watchdog)
//   +trace (executed writes and drained pulses)
// A run ends with "TEST PASSED", or "TEST FAILED" and a non-zero exit; the cycle watchdog
// fails a run that does not end.
module ita_tb_lpm;
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_tb_lpm_pkg::*;

  localparam cfg_t CFG = `ITA_CFG;
  localparam bit IS_EDGE = (CFG == CFG_EDGE);

  logic clk = 1'b0;
  always #0.8 clk = ~clk;  // 625 MHz

  ita_tb_lpm_if vif (.clk(clk));

  longint cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  ita_lpm #(
      .CFG(CFG)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (vif.rst_n),
      // lookups
      .i_key        (vif.key),
      .o_res        (vif.res),
      // table access
      .i_ta_req     (vif.ta_req),
      .o_ta_rsp     (vif.ta_rsp),
      .o_ta_stall   (vif.ta_stall),
      // drain event, init sweep
      .o_irq_drained(vif.irq_drained),
      .o_init_done  (vif.init_done)
  );

  ita_lpm_env  env;
  int unsigned max_cycles = 4_000_000;

  initial begin
    string test_name;
    int unsigned seed;
    ita_lpm_test_base t;
    vif.rst_n = 1'b0;
    vif.key = '0;
    vif.ta_req = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "capacity";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($urandom(seed));
    env = new(vif, CFG.IPV4_PREFIXES, CFG.IPV6_PREFIXES, CFG.NHOPS, IS_EDGE);
    $display("ita_tb_lpm: test %s, seed %0d, %s: %0d IPv4 + %0d IPv6 prefixes, %0d next hops",
             test_name, seed, IS_EDGE ? "Edge-switch" : "Lab-min", CFG.IPV4_PREFIXES,
             CFG.IPV6_PREFIXES, CFG.NHOPS);
    case (test_name)
      "capacity": begin
        ita_lpm_test_capacity c;
        c = new(env);
        t = c;
      end
      "update": begin
        ita_lpm_test_update c;
        c = new(env);
        t = c;
      end
      "drain": begin
        ita_lpm_test_drain c;
        c = new(env);
        t = c;
      end
      "stall": begin
        ita_lpm_test_stall c;
        c = new(env);
        t = c;
      end
      "errors": begin
        ita_lpm_test_errors c;
        c = new(env);
        t = c;
      end
      "reset": begin
        ita_lpm_test_reset c;
        c = new(env);
        t = c;
      end
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $fatal(1, "unknown test");
      end
    endcase
    t.run();
    env.finish();
    if (env.errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", env.errors);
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
endmodule : ita_tb_lpm
