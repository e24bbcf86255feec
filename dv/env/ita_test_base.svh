// ita_test_base: the small base class of the top-level tests. It builds the environment,
// drives the resets of every domain, waits for the init sweep, reads the counters back and
// compares them with the model, and prints the verdict. A test overrides body().
//
// Plusargs: +seed=N (random seed), and the test's own.
class ita_test_base;
  string             name;
  ita_cfg_pkg::cfg_t c;
  ita_env            env;
  int unsigned       seed;
  int unsigned       errors;
  bit                edge_cfg;
  ita_mdl_counters   dut_cnt;  // the switch's counters as check_counters() last read them

  function new(string n, ita_cfg_pkg::cfg_t cfg);
    name     = n;
    c        = cfg;
    errors   = 0;
    edge_cfg = (cfg.CORE_W == 512);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    env = new(cfg);
  endfunction

  function void fail(string msg);
    errors++;
    $error("%s: %s", name, msg);
  endfunction

  virtual task body();
  endtask

  // Prints one measured figure in the form the README quotes: "MEASURE <what> = <n> <unit>".
  function void measure(string what, longint unsigned n, string unit);
    $display("MEASURE %s = %0d %s", what, n, unit);
  endfunction

  task run();
    string cname;
    cname = edge_cfg ? "edge" : "lab";
    $display("%s: configuration %s, seed %0d", name, cname, seed);
    env.start();
    body();
    report();
  endtask

  // Drives every reset low, then releases them one by one in random order, spread over
  // spread_cycles core cycles.
  task reset_all(int unsigned low_cycles, int unsigned spread_cycles);
    virtual ita_clk_rst_if cr;
    int unsigned order[$];
    cr = env.crif;
    cr.core_rst_n = 1'b0;
    cr.ctrl_rst_n = 1'b0;
    cr.rx_rst_n = '0;
    cr.tx_rst_n = '0;
    repeat (low_cycles) @(posedge cr.core_clk);
    for (int unsigned i = 0; i < 2 + 2 * env.cfg.nports; i++) order.push_back(i);
    order.shuffle();
    foreach (order[i]) begin
      repeat ($urandom_range(spread_cycles)) @(posedge cr.core_clk);
      release_one(order[i]);
    end
  endtask

  local function void release_one(int unsigned i);
    virtual ita_clk_rst_if cr;
    cr = env.crif;
    if (i == 0) cr.core_rst_n = 1'b1;
    else if (i == 1) cr.ctrl_rst_n = 1'b1;
    else if (i < 2 + env.cfg.nports) cr.rx_rst_n[i-2] = 1'b1;
    else cr.tx_rst_n[i-2-env.cfg.nports] = 1'b1;
  endfunction

  // Asserts every reset, one by one in random order over spread_cycles core cycles.
  task assert_resets(int unsigned spread_cycles);
    virtual ita_clk_rst_if cr;
    int unsigned order[$];
    cr = env.crif;
    for (int unsigned i = 0; i < 2 + 2 * env.cfg.nports; i++) order.push_back(i);
    order.shuffle();
    foreach (order[i]) begin
      repeat ($urandom_range(spread_cycles)) @(posedge cr.core_clk);
      if (order[i] == 0) cr.core_rst_n = 1'b0;
      else if (order[i] == 1) cr.ctrl_rst_n = 1'b0;
      else if (order[i] < 2 + env.cfg.nports) cr.rx_rst_n[order[i]-2] = 1'b0;
      else cr.tx_rst_n[order[i]-2-env.cfg.nports] = 1'b0;
    end
  endtask

  // Waits for the init sweep (STATUS) and checks the identification registers.
  task init();
    bit done;
    bit [31:0] v;
    env.axil.reset_signals();
    repeat (20) @(posedge env.crif.ctrl_clk);
    env.regs.wait_init_done(20000, done);
    if (!done) fail("init sweep not done after 20000 status reads");
    env.regs.read_reg(ita_regs_pkg::REG_ID, v);
    if (v != ita_regs_pkg::ID_VALUE) fail($sformatf("ID register %08x", v));
    env.regs.read_reg(ita_regs_pkg::REG_CONFIG0, v);
    if (v != ita_regs_pkg::config0_value(c)) fail($sformatf("CONFIG0 register %08x", v));
    env.mdl.tbl.reset();
    env.regs.forget_macs();
    env.regs.forget_wdata();
  endtask

  // Reads the counters back and compares them with the model's (scoreboard finish() first).
  task check_counters(bit strict);
    ita_mdl_counters dut;
    int unsigned bad;
    dut = new(env.cfg);
    env.read_counters(dut);
    dut_cnt = dut;
    bad = env.sb.check_counters(dut, strict);
    $display("%s: counters read back through AXI4-Lite: %0d mismatches", name, bad);
    if (bad != 0) errors++;
  endtask

  function longint unsigned dut_drop_total(ita_mdl_counters dut);
    longint unsigned n;
    n = 0;
    for (int unsigned r = 0; r < ita_pkg::NUM_DROP_REASONS; r++) n += dut.drop[r].pkts;
    return n;
  endfunction

  task report();
    int unsigned n;
    n = errors + env.sb.errors + env.agent_errors();
    $display("%s: scoreboard: %s", name, env.sb.summary());
    $display("%s: agents: %0d AXI4-Lite writes, %0d reads, %0d table accesses", name,
             env.axil.writes, env.axil.reads, env.regs.ta_accesses);
    begin
      string st;
      st = "";
      foreach (env.core_mon.coll_cycles[k])
      st = {st, $sformatf(" %0d", env.core_mon.coll_cycles[k])};
      $display(
          "%s: same-type header collisions at the parser: %0d cycles (by stage:%s), %0d of them %s",
          name, env.core_mon.coll_total(), st, env.core_mon.coll_eg_bp_total(),
          "with egress back-pressure from a MAC");
    end
    if (n == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", n);
  endtask
endclass : ita_test_base
