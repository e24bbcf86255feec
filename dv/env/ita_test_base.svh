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
  // Confirmed outcomes of the run (tally()): drops where the model and the switch's counter
  // both have them, trap reasons of the copies received at the CPU port, resolver rows, copy
  // kinds received
  longint unsigned   reached_drop[int unsigned];
  longint unsigned   reached_trap[int unsigned];
  longint unsigned   reached_row[int unsigned];
  longint unsigned   reached_kind[int unsigned];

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
    env.mdl.learn.reset();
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
    bad = env.sb.check_counters(dut, strict, env.read_mc);
    $display("%s: counters read back through AXI4-Lite: %0d mismatches", name, bad);
    if (bad != 0) errors++;
  endtask

  // No cell leaked at quiescence (after a drain): the buffer manager's free counts of both
  // banks (TBL_BM_STATUS, bits 15:0 and 31:16) add up to the buffer's cells, and no dropped
  // frame waits for its cells to be freed (bits 79:64), the buffer manager chapter's layout.
  task check_no_leak();
    bit [127:0] d;
    int unsigned free_cells;
    repeat (2000) @(posedge env.crif.core_clk);
    env.regs.ta_read(ita_pkg::TBL_BM_STATUS, 0, d);
    free_cells = int'(d[15:0]) + int'(d[31:16]);
    $display("%s: buffer at quiescence: %0d of %0d cells free, %0d dropped frames waiting", name,
             free_cells, env.cfg.ncells, d[79:64]);
    if (free_cells != env.cfg.ncells || d[79:64] != 0)
      fail($sformatf("cells leaked: %0d of %0d cells free at quiescence", free_cells, env.cfg.ncells
           ));
  endtask

  // Adds the scoreboard's tallies of the phase that just finished (after finish() and
  // check_counters()) to the run's.
  function void tally();
    foreach (env.mdl.cnt.drop[r]) begin
      longint unsigned n;
      n = env.mdl.cnt.drop[r].pkts;
      if (dut_cnt != null && dut_cnt.drop[r].pkts < n) n = dut_cnt.drop[r].pkts;
      if (!reached_drop.exists(r)) reached_drop[r] = 0;
      reached_drop[r] += n;
    end
    foreach (env.sb.trap_by_reason[r]) begin
      if (!reached_trap.exists(r)) reached_trap[r] = 0;
      reached_trap[r] += env.sb.trap_by_reason[r];
    end
    foreach (env.sb.row_count[r]) begin
      if (!reached_row.exists(r)) reached_row[r] = 0;
      reached_row[r] += env.sb.row_count[r];
    end
    foreach (env.sb.copies_by_kind[k]) begin
      if (!reached_kind.exists(k)) reached_kind[k] = 0;
      reached_kind[k] += env.sb.copies_by_kind[k];
    end
  endfunction

  // Fails unless the drop reason, trap reason, resolver row or copy kind was reached.
  function void need_drop(ita_pkg::drop_reason_e r);
    longint unsigned n;
    n = reached_drop.exists(r) ? reached_drop[r] : 0;
    $display("%s: reached drop %s: %0d frames", name, r.name(), n);
    if (n == 0) fail($sformatf("drop reason %s not reached", r.name()));
  endfunction

  function void need_trap(ita_pkg::trap_reason_e r);
    longint unsigned n;
    n = reached_trap.exists(r) ? reached_trap[r] : 0;
    $display("%s: reached trap %s: %0d copies at the CPU port", name, r.name(), n);
    if (n == 0) fail($sformatf("trap reason %s not reached", r.name()));
  endfunction

  function void need_row(ita_mdl_resolver::row_e r);
    longint unsigned n;
    n = reached_row.exists(r) ? reached_row[r] : 0;
    $display("%s: reached resolver row %s: %0d frames", name, r.name(), n);
    if (n == 0) fail($sformatf("resolver row %s not reached", r.name()));
  endfunction

  function void need_kind(ita_mdl_copy::kind_e k);
    longint unsigned n;
    n = reached_kind.exists(k) ? reached_kind[k] : 0;
    $display("%s: reached copy kind %s: %0d copies received", name, k.name(), n);
    if (n == 0) fail($sformatf("copy kind %s not reached", k.name()));
  endfunction

  // Random agents: ingress gaps (also inside frames), egress tready ready_min..100 per cent,
  // short and long pause episodes, trap-stream tready.
  function void random_agents(int unsigned ready_min);
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      env.drv[p].gap_mode       = ita_mac_driver::GAP_RANDOM;
      env.drv[p].idle_max       = 24;
      env.drv[p].mid_gap_pct    = 2;
      env.mon[p].ready_pct      = ready_min + $urandom_range(100 - ready_min);
      env.mon[p].pause_en       = 1'b1;
      env.mon[p].pause_long_pct = 5;
    end
    env.cpu.trap_ready_pct = 60;
  endfunction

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
