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
// offered); every model commit seen on the request bus; every status poll reports drained
// within its bound; no cell leaked and no frame left in an ingress FIFO at quiescence.
// Drops the model cannot time: the load offers some ports more than they transmit (the
// random gaps and lengths put more frames on some routes' ports than others: on the
// Edge-switch ports 2 to 4 and the CPU port, whose consumer takes 70 % of the beats, for
// longer than the buffer holds them), so the admission thresholds (their reset state) drop
// the excess of those queues; on Lab-min, whose core carries less than its four ports,
// ingress overflow takes frames too. Such drops are reconciled with the counters as in the
// random runs: the frames the scoreboard misses equal the drops of the untimed reasons the
// switch counted, per queue as the queue drop counters and the replicator's queue drop
// counters allow and per source port as the receive counters allow (ita_scoreboard
// check_losses); the drops are printed by reason and by queue.
// Plusargs: +changes=N (default 12), +gap=N core cycles between changes (default 600),
// +profile (the parser-input figures per 10,000 core cycles, for information).
class ita_test_route_change extends ita_test_base;
  localparam longint unsigned PROFILE_W = 10000;
  int unsigned changes;
  int unsigned gap;
  bit stop;
  // Core bus at the parser input while the traffic runs (information): cycles, cycles with a
  // word taken, with a word offered and not taken, without the buffer manager's ready
  longint unsigned core_cycles;
  longint unsigned core_words;
  longint unsigned core_held;
  longint unsigned core_held_sop;  // ... of them with a frame's first word (result credits)
  longint unsigned core_bm_bp;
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

  // With +profile also per window of PROFILE_W core cycles: words taken, cycles held back,
  // cycles without the buffer manager's ready, table-access requests on the request bus.
  local task watch_core();
    virtual ita_core_probe_if v;
    bit profile;
    longint unsigned w_words;
    longint unsigned w_held;
    longint unsigned w_held_sop;
    longint unsigned w_bp;
    longint unsigned w_ta;
    longint unsigned w_n;
    profile = $test$plusargs("profile");
    v = env.core_mon.vif;
    w_words = 0;
    w_held = 0;
    w_held_sop = 0;
    w_bp = 0;
    w_ta = 0;
    w_n = 0;
    while (!stop) begin
      @(posedge v.clk);
      core_cycles++;
      if (v.prs_vld && v.prs_rdy) core_words++;
      if (v.prs_vld && !v.prs_rdy) core_held++;
      if (v.prs_vld && !v.prs_rdy && v.prs_ctl.sop) core_held_sop++;
      if (!v.prs_out_rdy) core_bm_bp++;
      if (!profile) continue;
      w_n++;
      if (v.prs_vld && v.prs_rdy) w_words++;
      if (v.prs_vld && !v.prs_rdy) w_held++;
      if (v.prs_vld && !v.prs_rdy && v.prs_ctl.sop) w_held_sop++;
      if (!v.prs_out_rdy) w_bp++;
      if (v.ta_req.vld) w_ta++;
      if (w_n == PROFILE_W) begin
        $display("%s: profile at core cycle %0d: %0d words, %0d held (%0d %s), %0d %s, %0d %s",
                 name, env.crif.core_cycle, w_words, w_held, w_held_sop, "on a first word", w_bp,
                 "without BM ready", w_ta, "table accesses");
        w_words = 0;
        w_held = 0;
        w_held_sop = 0;
        w_bp = 0;
        w_ta = 0;
        w_n = 0;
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

  // At quiescence no source holds a frame or a row in its ingress FIFO (TBL_ING_PORT, the
  // ingress chapter's layout: rows 15:0, complete frames waiting 31:16).
  local task check_ingress_empty();
    for (int unsigned p = 0; p <= env.cfg.nports; p++) begin
      bit [127:0] d;
      env.regs.ta_read(ita_pkg::TBL_ING_PORT, p, d);
      if (d[15:0] != 0 || d[31:16] != 0)
        fail($sformatf(
             "source %0d: %0d rows and %0d complete frames left in its ingress FIFO %s",
             p,
             d[15:0],
             d[31:16],
             "at quiescence"
             ));
    end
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
    // Drops the model cannot time may take frames (see the header), reconciled with the
    // counters
    env.mdl.lossy = 1'b1;
    env.read_mc = 1'b1;
    env.core_mon.track_res = 1'b1;
    env.defer_all = 1'b1;
    env.track_lpm = 1'b1;
    stop = 1'b0;
    core_cycles = 0;
    core_words = 0;
    core_held = 0;
    core_held_sop = 0;
    core_bm_bp = 0;
    fork
      feed();
      watch_core();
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
    $display("%s: parser input while the traffic ran: %0d core cycles, %0d %s %0d %s %0d %s", name,
             core_cycles, core_words, "with a word taken,", core_held, "with a word held back,",
             core_bm_bp, "without the buffer manager's ready (information)");
    $display("%s: %0d of the cycles held back with a frame's first word offered (information)",
             name, core_held_sop);
    check_no_leak();
    check_ingress_empty();
    env.sb.finish();
    check_counters(1'b0);
    begin
      int unsigned bad;
      bad = env.sb.check_losses(dut_cnt, env.read_mc);
      $display("%s: losses by queue and source port against the counters: %0d mismatches", name,
               bad);
      if (bad != 0) fail("losses by queue and source port differ from the counters");
    end
    $display("%s: %0d frames lost (%0d unicast, %0d replicated), %0d copies lost; %s", name,
             env.sb.lost, env.sb.lost_uc, env.sb.lost_rep, env.sb.lost_copies,
             "every loss reconciled with the untimed drops counted");
    $display("%s: %0d deferred decisions, %0d changed by a commit, %0d either-way", name,
             env.sb.deferred_total, env.sb.deferred_changed, env.sb.either_total);
    if (env.sb.deferred_changed == 0) fail("no frame's decision was changed by a commit");
  endtask
endclass : ita_test_route_change
