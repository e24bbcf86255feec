// ita_test_counters: every counter of the observability unit against the model's counts after
// random runs, and the atomic snapshot (the observability chapter, "Tables", "Snapshot").
//
// Setup as the multicast run (flood groups, the group of MAC_GROUP, a mirror port, entries with
// mirror and copy flags) plus the routing setup (routes, next hops of every action); the odd MAC
// ports take frames up to a smaller maximum (1,518 bytes on the Edge-switch, 300 on Lab-min), so
// that oversize frames are truncated and dropped there. Phase 1: random bridged and routed frames
// (ita_seq_unicast with tuser errors, runts, oversize frames and header faults; ita_seq_routed; CPU
// injects with invalid headers), receive disabled on port 0 and transmit disabled on port 2, egress
// tready 80-100%, short pauses; drained; then every port enabled and a snapshot requested
// (TBL_OBS_CTRL entry 0). Phase 2: as many frames again, drained. Checks: the live counters of
// every table (port, queue, drop reason, the replicator's copies and copy drops, the exact-match
// events) against the model's counts of both phases; the snapshot values of every table against the
// model's counts of phase 1 alone, while phase 2 kept counting; no drop the model cannot time
// (strict); TBL_OBS_CTRL reports one snapshot more than before; no cell leaked at quiescence. Phase
// 3, a storm of one-beat runts (1 to 8 bytes) with tvalid held high on every MAC port, one good
// frame in every 40: every counter again equal to the model's (strict). Phase 4, congestion: every
// other MAC port sends frames of the port maximum with tvalid held high to port 0, whose MAC takes
// 30% of the beats (on the Edge-switch port 0's queues with the smallest dynamic admission
// threshold), while port 0 sends to port 1: drops the model cannot time (admission, buffer
// exhausted, ingress overflow) must occur, and every counter is reconciled with the frames lost
// (the scoreboard's non-strict comparison). At the end every drop reason that the traffic of phases
// 1 to 3 produces must have been counted by the switch and predicted by the model (need_drop), and
// at least one untimed drop must have been counted in phase 4.
// Plusargs: +frames=N per phase (default 600), +runts=N runts per port in phase 3 (default 400),
// +congest=N frames per port in phase 4 (default 60, Edge-switch 30).
class ita_test_counters extends ita_test_base;
  int unsigned frames;
  int unsigned runts;
  int unsigned congest;
  ita_bridge_setup bs;
  ita_route_setup rs;
  ita_seq_unicast su;
  ita_seq_routed sr;

  function new(ita_cfg_pkg::cfg_t cfg);
    super.new("counters", cfg);
    if (!$value$plusargs("frames=%d", frames)) frames = 600;
    if (!$value$plusargs("runts=%d", runts)) runts = 400;
    // Phase 4 must exceed Lab-min's buffer (256 cells) or, on the Edge-switch, port 0's
    // threshold (see congestion())
    if (!$value$plusargs("congest=%d", congest)) congest = (cfg.CORE_W == 512) ? 30 : 60;
  endfunction

  local task traffic(string what);
    bit ok;
    for (int unsigned i = 0; i < frames; i++) begin
      int unsigned k;
      k = $urandom_range(99);
      if (k < 4) void'(env.send(su.gen_inject()));
      else if (k < 35) void'(env.send(sr.gen_frame($urandom_range(env.cfg.nports - 1))));
      else void'(env.send(su.gen_frame($urandom_range(env.cfg.nports - 1))));
    end
    env.drain(20000, 64'd3_000_000, ok);
    if (!ok) fail($sformatf("%s: traffic did not drain", what));
  endtask

  // Port enables (bit = port disabled) and maxima: odd ports take the smaller maximum.
  local task set_ports(bit [7:0] rx_off, bit [7:0] tx_off);
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      int unsigned ml;
      ml = (p % 2 == 1) ? (edge_cfg ? 1518 : 300) : env.cfg.max_frame;
      env.regs.set_port(p, !rx_off[p], !tx_off[p], ml);
      env.mdl.tbl.max_len[p] = ml;
      env.mdl.tbl.rx_en[p]   = !rx_off[p];
      env.mdl.tbl.tx_en[p]   = !tx_off[p];
    end
    // The enables cross into the port clocks or are sampled per frame: let them settle.
    repeat (200) @(posedge env.crif.core_clk);
  endtask

  // Phase 3: one-beat runts with tvalid held high on every MAC port, a good frame every 40.
  local task runt_storm();
    bit ok;
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      env.drv[p].gap_mode = ita_mac_driver::GAP_ZERO;
      env.drv[p].mid_gap_pct = 0;
    end
    for (int unsigned i = 0; i < runts; i++) begin
      for (int unsigned p = 0; p < env.cfg.nports; p++) begin
        ita_frame f;
        if (i % 40 == 39) begin
          f = ita_seq_fixed::udp_frame(env.new_id(), p, (p + 1) % env.cfg.nports,
                                       60 + $urandom_range(100));
        end else begin
          f = new();
          repeat (1 + $urandom_range(7)) f.data.push_back(8'($urandom));
          f.id         = env.new_id();
          f.src_port   = p;
          f.stack_name = "runt";
        end
        void'(env.send(f));
      end
    end
    env.drain(20000, 64'd3_000_000, ok);
    if (!ok) fail("phase 3: runt storm did not drain");
  endtask

  // Phase 4: congestion of port 0 from every other MAC port, frames of the port maximum
  // (at most 1,500 bytes) with tvalid held high; port 0 sends to port 1 meanwhile.
  local task congestion();
    bit ok;
    env.mdl.lossy = 1'b1;
    env.mon[0].ready_pct = 30;
    // Edge-switch: the buffer (16,384 cells) would take over a millisecond of traffic to fill
    // and drain; port 0's queues get the smallest dynamic threshold instead (ALPHA 1: 1/64 of
    // the free buffer, the buffer manager chapter), so admission drops come within a few
    // frames
    if (edge_cfg)
      for (int unsigned q = 0; q < env.cfg.nqueues; q++)
        env.regs.set_bm_qadm(env.cfg.qid(0, q), 1, 0);
    for (int unsigned i = 0; i < congest; i++) begin
      for (int unsigned p = 0; p < env.cfg.nports; p++) begin
        int unsigned ml;
        ml = env.mdl.tbl.max_len[p];
        if (ml > 1500) ml = 1500;
        void'(env.send(
            ita_seq_fixed::udp_frame(env.new_id(), p, (p == 0) ? 1 : 0, ml - $urandom_range(40))
        ));
      end
    end
    env.drain(40000, 64'd6_000_000, ok);
    if (!ok) fail("phase 4: congestion traffic did not drain");
    env.mon[0].ready_pct = 100;
    // Back to the reset state (the buffer manager chapter)
    if (edge_cfg)
      for (int unsigned q = 0; q < env.cfg.nqueues; q++)
        env.regs.set_bm_qadm(env.cfg.qid(0, q), ita_mdl_tables::ADM_ALPHA_RESET,
                             ita_mdl_tables::ADM_RESERVE_RESET);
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
    longint unsigned untimed0;
    longint unsigned untimed1;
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
    set_ports(8'h01, 8'h04);
    traffic("phase 1");
    env.sb.finish();
    set_ports(8'h00, 8'h00);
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
    // Phase 3: runt storm, strict
    runt_storm();
    env.sb.finish();
    check_counters(1'b1);
    if (same("live counters after the runt storm", dut_cnt, env.mdl.cnt) != 0)
      fail("live counters differ from the model's counts after the runt storm");
    untimed0 = untimed_total(dut_cnt);
    tally();
    need_drop(ita_pkg::DROP_RX_DISABLED);
    need_drop(ita_pkg::DROP_RUNT);
    need_drop(ita_pkg::DROP_OVERSIZE);
    need_drop(ita_pkg::DROP_MAC_ERROR);
    need_drop(ita_pkg::DROP_MALFORMED);
    need_drop(ita_pkg::DROP_UNKNOWN_VLAN);
    need_drop(ita_pkg::DROP_VLAN_FILTER);
    need_drop(ita_pkg::DROP_SAME_PORT);
    need_drop(ita_pkg::DROP_DISCARD_ENTRY);
    need_drop(ita_pkg::DROP_SRC_DISCARD);
    need_drop(ita_pkg::DROP_NO_ROUTE);
    need_drop(ita_pkg::DROP_TTL_EXPIRED);
    need_drop(ita_pkg::DROP_NEXT_HOP);
    need_drop(ita_pkg::DROP_IP_EXCEPTION);
    need_drop(ita_pkg::DROP_TX_DISABLED);
    need_drop(ita_pkg::DROP_INJECT_HEADER);
    // Phase 4: congestion, reconciled
    congestion();
    check_no_leak();
    env.sb.finish();
    check_counters(1'b0);
    untimed1 = untimed_total(dut_cnt);
    $display("%s: phase 4: %0d drops of untimed reasons counted", name, untimed1 - untimed0);
    if (untimed1 == untimed0) fail("phase 4: no drop of an untimed reason occurred");
  endtask

  // Drops of the reasons the model cannot time, as a reading has them.
  local function longint unsigned untimed_total(ita_mdl_counters d);
    longint unsigned n;
    n = 0;
    for (int unsigned r = 0; r < ita_pkg::NUM_DROP_REASONS; r++)
    if (ita_scoreboard::untimed(ita_pkg::drop_reason_e'(r))) n += d.drop[r].pkts;
    return n;
  endfunction
endclass : ita_test_counters
