// ita_test_counters: every counter of the observability unit against the model's counts after
// random runs, and the atomic snapshot (the observability chapter, "Tables", "Snapshot").
//
// Setup as the multicast run (flood groups, the group of MAC_GROUP, a mirror port, entries
// with mirror and copy flags) plus the routing setup (routes, next hops of every action).
// Phase 1: random bridged and routed frames (ita_seq_unicast, ita_seq_routed; CPU injects),
// egress tready 80-100%, short pauses; drained; then a snapshot is requested (TBL_OBS_CTRL
// entry 0). Phase 2: as many frames again, drained. Checks: the live counters of every table
// (port, queue, drop reason, the replicator's copies and copy drops, the exact-match events)
// against the model's counts of both phases; the snapshot values of every table against the
// model's counts of phase 1 alone, while phase 2 kept counting; no drop the model cannot time
// (strict); TBL_OBS_CTRL reports one snapshot more than before; no cell leaked at quiescence.
// Plusargs: +frames=N per phase (default 600).
class ita_test_counters extends ita_test_base;
  int unsigned frames;
  ita_bridge_setup bs;
  ita_route_setup rs;
  ita_seq_unicast su;
  ita_seq_routed sr;

  function new(ita_cfg_pkg::cfg_t cfg);
    super.new("counters", cfg);
    if (!$value$plusargs("frames=%d", frames)) frames = 600;
  endfunction

  local task traffic(string what);
    bit ok;
    for (int unsigned i = 0; i < frames; i++) begin
      int unsigned k;
      k = $urandom_range(99);
      if (k < 3) void'(env.send(su.gen_inject()));
      else if (k < 35) void'(env.send(sr.gen_frame($urandom_range(env.cfg.nports - 1))));
      else void'(env.send(su.gen_frame($urandom_range(env.cfg.nports - 1))));
    end
    env.drain(20000, 64'd3_000_000, ok);
    if (!ok) fail($sformatf("%s: traffic did not drain", what));
  endtask

  // Compares a counter reading with the model's, every entry exactly.
  local function int unsigned same(string what, ita_mdl_counters d, ita_mdl_counters m);
    int unsigned bad;
    bad = 0;
    foreach (m.rx[p]) if (d.rx[p] != m.rx[p] || d.tx[p] != m.tx[p]) bad++;
    foreach (m.enq[q])
    if (d.enq[q] != m.enq[q] || d.deq[q] != m.deq[q] || d.qdrop[q] != m.qdrop[q] ||
        d.mc_copy[q] != m.mc_copy[q] || d.mc_qdrop[q] != m.mc_qdrop[q])
      bad++;
    foreach (m.drop[r]) if (d.drop[r] != m.drop[r] || d.mc_drop[r] != m.mc_drop[r]) bad++;
    foreach (m.em[e]) if (d.em[e].pkts != m.em[e].pkts) bad++;
    $display("%s: %s: %0d counter entries differ from the model", name, what, bad);
    if (bad != 0) begin
      foreach (m.rx[p])
      if (d.rx[p] != m.rx[p] || d.tx[p] != m.tx[p])
        $display(
            "  port %0d: rx %0d/%0d tx %0d/%0d, model rx %0d/%0d tx %0d/%0d",
            p,
            d.rx[p].pkts,
            d.rx[p].bytes,
            d.tx[p].pkts,
            d.tx[p].bytes,
            m.rx[p].pkts,
            m.rx[p].bytes,
            m.tx[p].pkts,
            m.tx[p].bytes
        );
      foreach (m.drop[r])
      if (d.drop[r] != m.drop[r] || d.mc_drop[r] != m.mc_drop[r])
        $display(
            "  reason %0d: drop %0d mc %0d, model drop %0d mc %0d",
            r,
            d.drop[r].pkts,
            d.mc_drop[r].pkts,
            m.drop[r].pkts,
            m.mc_drop[r].pkts
        );
    end
    return bad;
  endfunction

  virtual task body();
    ita_mdl_counters snap_mdl;
    ita_mdl_counters snap_dut;
    bit [127:0] c0;
    bit [127:0] c1;
    reset_all(40, 20);
    init();
    bs = new();
    bs.floods = 1'b1;
    bs.grp_ports = 9'h005;
    bs.mirror_port = env.cfg.nports - 1;
    bs.mir_port = 1;
    bs.mir_queue = env.cfg.nqueues - 1;
    bs.apply(env);
    rs = new();
    rs.apply(env);
    su = new(env, bs);
    su.oversize_pct = 0;
    su.len_cap = edge_cfg ? 1500 : 400;
    sr = new(env, rs);
    sr.len_max = edge_cfg ? 1000 : 300;
    random_agents(80);
    // Offered load below what the core carries (Lab-min's core is below its four ports), so
    // that no drop the model cannot time occurs and every count is exact
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      env.mon[p].pause_long_pct = 0;
      env.drv[p].idle_max = edge_cfg ? 24 : 96;
    end
    env.cpu.trap_ready_pct = 100;
    env.mdl.lossy = 1'b0;
    env.read_mc = 1'b1;
    traffic("phase 1");
    env.sb.finish();
    snap_mdl = new(env.cfg);
    snap_mdl.copy_from(env.mdl.cnt);
    env.regs.ta_read(ita_pkg::table_id_e'(env.regs.TBL_OBS_CTRL), 0, c0);
    env.regs.snapshot();
    traffic("phase 2");
    check_no_leak();
    env.sb.finish();
    check_counters(1'b1);
    env.regs.ta_read(ita_pkg::table_id_e'(env.regs.TBL_OBS_CTRL), 0, c1);
    if (c1[15:8] != 8'(c0[15:8] + 1))
      fail($sformatf("snapshot count %0d before the request, %0d after", c0[15:8], c1[15:8]));
    snap_dut = new(env.cfg);
    env.read_counters(snap_dut, 1'b1);
    if (same("snapshot of phase 1", snap_dut, snap_mdl) != 0)
      fail("snapshot values differ from the model's counts of phase 1");
    if (same("live counters after phase 2", dut_cnt, env.mdl.cnt) != 0)
      fail("live counters differ from the model's counts");
  endtask
endclass : ita_test_counters
