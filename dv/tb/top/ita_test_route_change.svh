// ita_test_route_change: route changes under traffic, committed by pointer swap (the
// prefix-match chapter, "Route updates and commit"), against the model.
//
// Setup as the routing test (ita_route_setup). Routed frames to the IPv4 and IPv6 sets (no
// MPLS, no route exceptions: TTL 64) come from every MAC port while the test makes route
// changes one after the other: the next hop of 10.1.2.0/24 (and back), a new 10.1.3.0/25, its
// removal, the next hop of 2001:db8:1::/48, each several times. Each change is built by the
// route programmer in unused nodes and committed by one root write; the model's route set
// takes the change from the commit: the environment sees the root write's request on the
// table-access bus (track_lpm) and every frame is decided at the cycle of its lookups
// (defer_all, the core-bus monitor's parse-result cycles). A frame whose lookup is within one
// cycle of the commit is predicted either way (ita_mdl_expect alt): old or new route set,
// never a mix. After each commit the test waits until TBL_LPM_STATUS reports drained, then the
// old nodes are free again.
// Checks: every copy by the scoreboard; every counter against the model; at least one
// decision that a commit changed (a frame's prediction differs from the one made when it was
// offered); every status poll reports drained within its bound; no cell leaked at quiescence.
// Edge-switch: no drop the model cannot time (strict); Lab-min, whose core carries less than
// its four ports, reconciles ingress overflow drops with the counters.
// Plusargs: +changes=N (default 12), +gap=N core cycles between changes (default 600).
class ita_test_route_change extends ita_test_base;
  int unsigned changes;
  int unsigned gap;
  bit stop;
  ita_bridge_setup bs;
  ita_route_setup rs;
  ita_seq_routed sr;

  function new(ita_cfg_pkg::cfg_t cfg);
    super.new("route_change", cfg);
    if (!$value$plusargs("changes=%d", changes)) changes = 12;
    if (!$value$plusargs("gap=%d", gap)) gap = 600;
  endfunction

  local task feed();
    while (!stop) begin
      @(posedge env.crif.core_clk);
      for (int unsigned p = 0; p < env.cfg.nports; p++) begin
        if (env.drv[p].mbx.num() >= 2) continue;
        void'(env.send(sr.gen_frame(p)));
      end
    end
  endtask

  local task change(int unsigned i);
    bit ok;
    bit drained;
    ita_mdl_tables t;
    t = env.mdl.tbl;
    case (i % 4)
      0: begin
        t.del_route(ita_pkg::LPM_IPV4, rs.v4(10, 1, 2, 0), 24, t.PENDING, t.PENDING);
        t.add_route(ita_pkg::LPM_IPV4, rs.v4(10, 1, 2, 0), 24, (i % 8 == 0) ? 1 : 2, t.PENDING,
                    t.PENDING);
        env.lpm.commit_family(ita_pkg::LPM_IPV4, ok);
      end
      1: begin
        t.add_route(ita_pkg::LPM_IPV4, rs.v4(10, 1, 3, 0), 25, 1 + (i % 3), t.PENDING, t.PENDING);
        env.lpm.commit_family(ita_pkg::LPM_IPV4, ok);
      end
      2: begin
        t.del_route(ita_pkg::LPM_IPV4, rs.v4(10, 1, 3, 0), 25, t.PENDING, t.PENDING);
        env.lpm.commit_family(ita_pkg::LPM_IPV4, ok);
      end
      default: begin
        t.del_route(ita_pkg::LPM_IPV6, 64'h2001_0db8_0001_0000, 48, t.PENDING, t.PENDING);
        t.add_route(ita_pkg::LPM_IPV6, 64'h2001_0db8_0001_0000, 48, (i % 8 == 3) ? 1 : 2, t.PENDING,
                    t.PENDING);
        env.lpm.commit_family(ita_pkg::LPM_IPV6, ok);
      end
    endcase
    if (!ok) fail($sformatf("change %0d: the node pools ran out", i));
    env.lpm.wait_drained(50, drained);
    if (!drained) fail($sformatf("change %0d: not drained after 50 status reads", i));
  endtask

  virtual task body();
    bit ok;
    longint unsigned c0;
    reset_all(40, 20);
    init();
    bs = new();
    bs.hosts_per_port = 1;
    bs.randomize_tc = 1'b0;
    bs.apply(env);
    rs = new();
    rs.apply(env);
    sr = new(env, rs);
    sr.mpls_pct = 0;
    sr.no_route_pct = 0;
    sr.ttl_low_pct = 0;
    sr.exc_pct = 0;
    sr.len_max = 200;
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      env.drv[p].gap_mode  = ita_mac_driver::GAP_RANDOM;
      env.drv[p].idle_max  = edge_cfg ? 4 : 16;
      env.mon[p].ready_pct = 100;
      env.mon[p].pause_en  = 1'b0;
    end
    // Lab-min's core carries less than its four ports at line rate: ingress overflow may take
    // frames there (reconciled with the counters)
    env.mdl.lossy = !edge_cfg;
    env.core_mon.track_res = 1'b1;
    env.defer_all = 1'b1;
    env.track_lpm = 1'b1;
    stop = 1'b0;
    fork
      feed();
    join_none
    repeat (2000) @(posedge env.crif.core_clk);
    for (int unsigned i = 0; i < changes; i++) begin
      change(i);
      repeat (gap) @(posedge env.crif.core_clk);
    end
    stop = 1'b1;
    env.drain(20000, 64'd2_000_000, ok);
    if (!ok) fail("traffic did not drain");
    $display("%s: %0d commits seen on the request bus, %0d node writes, %0d root writes", name,
             env.lpm_commits, env.lpm.node_writes, env.lpm.root_writes);
    if (env.lpm_commits != changes)
      fail($sformatf("%0d changes, %0d commits taken by the model", changes, env.lpm_commits));
    check_no_leak();
    env.sb.finish();
    check_counters(edge_cfg);
    $display("%s: %0d deferred decisions, %0d changed by a commit, %0d either-way", name,
             env.sb.deferred_total, env.sb.deferred_changed, env.sb.either_total);
    if (env.sb.deferred_changed == 0) fail("no frame's decision was changed by a commit");
  endtask
endclass : ita_test_route_change
