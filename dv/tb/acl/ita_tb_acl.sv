// ita_tb_acl: testbench top of the ternary ACL ita_acl, alone.
//
// Function: the environment (ita_acl_env) presents lookups (one per cycle) and plays the
// table-access master; every result (exactly ACL_LATENCY = 8 cycles after its lookup), hit
// event and table response is checked against the model ita_acl_model, written from the
// specification chapter "Ternary ACL".
// Plusargs: +test=random|update|ipv6|reset  +seed=N  +rounds=N  +lookups=N  +commits=N
//   +max_cycles=N (watchdog)
// A run ends with "TEST PASSED", or "TEST FAILED" and a non-zero exit; the cycle watchdog
// fails a run that does not end.
module ita_tb_acl;
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_acl_pkg::*;
  import ita_tb_acl_pkg::*;

  logic clk = 1'b0;
  always #0.8 clk = ~clk;  // 625 MHz

  ita_tb_acl_if vif (.clk(clk));

  longint cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  ita_acl #(
      .CFG(CFG)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (vif.rst_n),
      .i_lkp_vld  (vif.lkp_vld),
      .i_lkp_res  (vif.lkp_res),
      .i_lkp_port (vif.lkp_port),
      .i_lkp_vid  (vif.lkp_vid),
      .o_res      (vif.res),
      .o_hit_evt  (vif.hit_evt),
      .i_ta_req   (vif.ta_req),
      .o_ta_rsp   (vif.ta_rsp),
      .o_init_done(vif.init_done)
  );

  ita_acl_env env;
  longint     max_cycles = 5_000_000;

  initial begin
    string test_name;
    int unsigned seed;
    ita_acl_test_base t;
    vif.rst_n = 1'b0;
    vif.lkp_vld = 1'b0;
    vif.lkp_res = '0;
    vif.lkp_port = '0;
    vif.lkp_vid = '0;
    vif.ta_req = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($urandom(seed));
    $display("ita_tb_acl: test %s, seed %0d, %s: %0d slots", test_name, seed,
             IS_EDGE ? "Edge-switch" : "Lab-min", SPEC_NSLOTS);
    env = new(vif);
    case (test_name)
      "random": begin
        ita_acl_test_random c;
        c = new(env);
        t = c;
      end
      "update": begin
        ita_acl_test_update c;
        c = new(env);
        t = c;
      end
      "ipv6": begin
        ita_acl_test_ipv6 c;
        c = new(env);
        t = c;
      end
      "reset": begin
        ita_acl_test_reset c;
        c = new(env);
        t = c;
      end
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $fatal(1, "unknown test");
      end
    endcase
    t.run();
    if (env.errors == 0 && env.n_lkp > 0 && env.n_hit > 0) begin
      $display("TEST PASSED: %s, %0d lookups checked, %0d hits, %0d table responses, %0d cycles",
               test_name, env.n_lkp, env.n_hit, env.n_ta, cyc);
      $finish;
    end else begin
      $display("TEST FAILED: %s, %0d errors, %0d lookups checked, %0d hits", test_name, env.errors,
               env.n_lkp, env.n_hit);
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
endmodule : ita_tb_acl
