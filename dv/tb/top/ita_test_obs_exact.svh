// ita_test_obs_exact: queue watermarks and latency histograms of the observability unit
// (chapter "Observability unit", "Latency histograms and watermarks", "Tables", "Snapshot")
// against the expectations the reference model computes from its own cycle counts
// (ita_mdl_obs, stepped by the scoreboard's watch_obs() with the queue manager's enqueues,
// dequeue requests and dequeue responses and the table-access requests).
//
// Setup: the bridging setup with flood groups, the group of MAC_GROUP, an ingress mirror
// port, entries with mirror and copy-to-CPU flags (as mc_random), random traffic classes.
// 1. Reset values: the bin edges E0..E6 read 8 << i; every watermark (read and clear) and
//    every bin reads 0 before traffic.
// 2. Fill: pause held on every MAC port, so that no MAC port's queue is dequeued; unicast
//    frames between MAC ports (none from the mirror port, none to the CPU port) enqueued and
//    held. Every watermark read while held and again after the drain: each queue exactly;
//    the buffer exactly (nothing was freed since its clear, so its highest occupancy is the
//    cells of the frames held, and CUR is that while held and 0 after the drain).
// 3. Random traffic with congestion (egress tready 15-60 %, pause episodes, the multicast mix
//    of mc_random), programmed ascending bin edges; meanwhile a reader reads and clears
//    watermarks (queues exactly; the buffer at least the cells the queues hold, at most the
//    buffer), reads and clears bins (between the events issued before the request and those
//    issued by the answer), requests snapshots and reads snapshot bins (exactly). After the
//    drain: every queue's watermark, every bin (live and, after a snapshot, snapshot) exactly.
// 4. As 3 with edges out of order, equal and zero (the bin rule is the same).
// 5. Incast: every other MAC port sends short frames to port 0 with tvalid held high (+incast
//    frames each); the reader mostly reads watermarks, of queues that hold cells, so that
//    reads fall one or two cycles after a dequeue; every snapshot is read at the bins with a
//    dequeue event within 4 cycles of the snapshot cycle (where a cut one cycle off shows).
// The reads under traffic pick queues that hold cells (80 %); each snapshot under traffic is
// read at the bins near its cycle (as in 5) and at two random queues.
// Each read and clear takes the value out of the model's expectation (what was read), so the
// bins read at the end, plus everything cleared before, equal every dequeue's bin. At the end
// of each phase the bins read are those of the queues dequeued in the phase and of four
// other queues (snapshot value, then the live value with clear).
// Assumptions where the chapters leave the cycle open (questions to the specification's
// owner): a dequeue requested in cycle t leaves the queue's cell count in cycle t + 2 (the
// queue manager chapter, "Occupancy", "two cycles after the request"), an enqueue in cycle t
// counts from t + 1, a frame takes ceil(length / 64) cells; the buffer-wide occupancy is
// checked exactly only in phase 2 (cell allocation and freeing inside the buffer manager are
// not modelled), elsewhere against its bounds.
// Plusargs: +frames=N per traffic phase (default 800), +fill=N frames of phase 2 (default
// Lab-min 30, Edge-switch 200), +incast=N frames per port in phase 5 (default Lab-min 300,
// Edge-switch 150).
class ita_test_obs_exact extends ita_test_base;
  localparam bit [47:0] MAC_MIR = 48'h02_31_00_00_00_01;
  localparam bit [47:0] MAC_CPY = 48'h02_32_00_00_00_01;
  localparam bit [47:0] MAC_GCPY = 48'h02_33_00_00_00_01;
  localparam int unsigned WM_BUF = 128;  // TBL_OBS_WM index of the buffer (buf bit 7)
  localparam int unsigned SNAP = 1 << 16;  // index bit SNAP
  int unsigned frames;
  int unsigned fill;
  ita_bridge_setup bs;
  ita_seq_unicast seq;
  ita_mdl_obs obs;
  bit traffic_on;
  // Checks made, by kind
  longint unsigned n_wm;
  longint unsigned n_wm_buf;
  longint unsigned n_hist;
  longint unsigned n_snap_rd;
  longint unsigned n_snaps;
  longint unsigned n_clr;
  longint unsigned n_near;  // snapshot reads of bins with an event near the snapshot cycle
  int unsigned wm_bias;  // extra share (per cent) of watermark reads
  int unsigned incast;

  function new(ita_cfg_pkg::cfg_t cfg);
    super.new("obs_exact", cfg);
    if (!$value$plusargs("frames=%d", frames)) frames = 800;
    if (!$value$plusargs("fill=%d", fill)) fill = (cfg.CORE_W == 512) ? 200 : 30;
    n_wm = 0;
    n_wm_buf = 0;
    n_hist = 0;
    n_snap_rd = 0;
    n_snaps = 0;
    n_clr = 0;
    n_near = 0;
    wm_bias = 0;
    if (!$value$plusargs("incast=%d", incast)) incast = (cfg.CORE_W == 512) ? 150 : 300;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Reads and their checks against the model
  // ---------------------------------------------------------------------------------------
  local task wm(int unsigned idx, bit clr, output bit [127:0] d);
    string msg;
    env.regs.ta_read(ita_pkg::TBL_OBS_WM, idx, d, clr);
    if (!obs.check_wm(d, msg)) fail({"watermark: ", msg});
    if (idx == WM_BUF) n_wm_buf++;
    else n_wm++;
    if (clr) n_clr++;
  endtask

  local task hist(int unsigned q, int unsigned b, bit snap, bit clr, output longint unsigned v);
    bit [127:0] d;
    string msg;
    env.regs.ta_read(ita_pkg::TBL_OBS_HIST, (snap ? SNAP : 0) | (q << 3) | b, d, clr);
    v = d[63:0];
    if (!obs.check_hist(v, msg)) fail({"histogram: ", msg});
    if (d[127:64] != 0)
      fail($sformatf("histogram queue %0d bin %0d: bytes %0d, not 0", q, b, d[127:64]));
    if (snap) n_snap_rd++;
    else n_hist++;
    if (clr) n_clr++;
  endtask

  local task snapshot();
    env.regs.snapshot();
    n_snaps++;
  endtask

  // Every queue's watermark (and the buffer's), read, then read and cleared.
  local task all_wm(string what, bit buf_zero);
    bit [127:0] d;
    for (int unsigned q = 0; q < env.cfg.total_queues(); q++) begin
      wm(q, 1'b0, d);
      wm(q, 1'b1, d);
    end
    wm(WM_BUF, 1'b0, d);
    if (buf_zero && d[31:16] != 0)
      fail($sformatf("%s: the buffer holds %0d cells at quiescence", what, d[31:16]));
    wm(WM_BUF, 1'b1, d);
  endtask

  // Every bin, live, then a snapshot and every bin's snapshot value, then read and cleared.
  // The bins of the queues dequeued since the last call (and of four other queues): a
  // snapshot and every such bin's snapshot value, then each read and cleared (exact at
  // quiescence). A bin not read here keeps its count in the model and is exact when read later.
  local task all_bins(string what, bit clear);
    longint unsigned v;
    longint unsigned tot;
    bit pick[int unsigned];
    int unsigned qs[$];
    foreach (obs.deq_q[q]) if (obs.deq_q[q] != 0) pick[q] = 1'b1;
    repeat (4) pick[$urandom_range(env.cfg.total_queues()-1)] = 1'b1;
    foreach (pick[q]) qs.push_back(q);
    foreach (obs.deq_q[q]) obs.deq_q[q] = 0;
    tot = 0;
    snapshot();
    foreach (qs[i])
      for (int unsigned b = 0; b < 8; b++) begin
        hist(qs[i], b, 1'b1, 1'b0, v);
        tot += v;
      end
    foreach (qs[i]) for (int unsigned b = 0; b < 8; b++) hist(qs[i], b, 1'b0, clear, v);
    $display("%s: %s: %0d queues read, their bins hold %0d dequeues (model: %0d dequeues in %s",
             name, what, qs.size(), tot, obs.deqs, $sformatf("all, latency up to %0d)",
                                                             obs.lat_max));
  endtask

  // Waits until the model holds no packet and nothing is pending, then some more cycles.
  local task settle(string what);
    int unsigned n;
    n = 0;
    while (!obs.idle() && n < 200000) begin
      @(posedge env.crif.core_clk);
      n++;
    end
    if (!obs.idle()) fail($sformatf("%s: queues not empty after %0d cycles", what, n));
    repeat (50) @(posedge env.crif.core_clk);
  endtask

  local task set_edges(longint unsigned e[7]);
    bit [127:0] d;
    for (int unsigned i = 0; i < 7; i++) begin
      d = '0;
      d[31:0] = 32'(e[i]);
      env.regs.ta_write(ita_pkg::table_id_e'(env.regs.TBL_OBS_CTRL), i + 1, d);
    end
    for (int unsigned i = 0; i < 7; i++) begin
      env.regs.ta_read(ita_pkg::table_id_e'(env.regs.TBL_OBS_CTRL), i + 1, d);
      if (d[31:0] != 32'(e[i]))
        fail($sformatf("edge E%0d reads %0d, written %0d", i, d[31:0], e[i]));
      if (obs.edge_val[i] != e[i])
        fail($sformatf("edge E%0d: the model took %0d", i, obs.edge_val[i]));
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------------------
  local task reset_values();
    bit [127:0] d;
    for (int unsigned i = 0; i < 7; i++) begin
      env.regs.ta_read(ita_pkg::table_id_e'(env.regs.TBL_OBS_CTRL), i + 1, d);
      if (d[31:0] != (32'd8 << i)) fail($sformatf("edge E%0d reads %0d after reset", i, d[31:0]));
    end
    all_wm("reset", 1'b1);
    all_bins("reset", 1'b0);
  endtask

  // Phase 2: frames held in their queues by pause on every MAC port.
  local task fill_phase();
    bit ok;
    bit [127:0] d;
    longint unsigned enq0;
    int unsigned cells;
    int unsigned src;
    int unsigned dst;
    // Pause episodes off, then pause held; the monitors' episode loop finishes its current
    // gap and episode (at most pause_gap_max + pause_short_max tx cycles) before it holds
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      env.mon[p].pause_en   = 1'b0;
      env.mon[p].pause_hold = 1'b1;
    end
    repeat (env.mon[0].pause_gap_max + env.mon[0].pause_short_max + 500)
      @(posedge env.mon[0].vif.clk);
    // Gaps that keep the offered load below the core bus: no frame may be lost here
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      env.drv[p].gap_mode = ita_mac_driver::GAP_RANDOM;
      env.drv[p].idle_max = 40;
    end
    enq0  = obs.enqs;
    cells = 0;
    for (int unsigned i = 0; i < fill; i++) begin
      int unsigned len;
      do src = $urandom_range(env.cfg.nports - 1); while (src == bs.mirror_port);
      dst = (src + 1 + $urandom_range(env.cfg.nports - 2)) % env.cfg.nports;
      len = 60 + $urandom_range(edge_cfg ? 1400 : 200);
      void'(env.send(ita_seq_fixed::udp_frame(env.new_id(), src, dst, len)));
      cells += ita_mdl_obs::cells_of(len);
    end
    // Every frame enqueued (one enqueue each), none dequeued
    begin
      int unsigned n;
      n = 0;
      while (obs.enqs - enq0 < fill && n < 400000) begin
        @(posedge env.crif.core_clk);
        n++;
      end
    end
    repeat (2000) @(posedge env.crif.core_clk);
    $display("%s: fill: %0d frames, %0d cells offered; %0d enqueued, %0d cells in queues", name,
             fill, cells, obs.enqs - enq0, obs.inq_cells);
    if (obs.enqs - enq0 != fill || obs.inq_cells != cells)
      fail("fill: not every frame was enqueued and held");
    obs.buf_exact = 1'b1;
    for (int unsigned q = 0; q < env.cfg.total_queues(); q++) wm(q, 1'b0, d);
    wm(WM_BUF, 1'b0, d);
    for (int unsigned p = 0; p < env.cfg.nports; p++) env.mon[p].pause_hold = 1'b0;
    env.drain(20000, 64'd3_000_000, ok);
    if (!ok) fail("fill: traffic did not drain");
    settle("fill");
    all_wm("fill, drained", 1'b1);
    obs.buf_exact = 1'b0;
    all_bins("fill", 1'b1);
  endtask

  // Reads under traffic until the traffic phase ends.
  local task reader();
    bit [127:0] d;
    longint unsigned v;
    while (traffic_on) begin
      int unsigned k;
      int unsigned q;
      int unsigned act[$];
      k = $urandom_range(99);
      q = $urandom_range(env.cfg.total_queues() - 1);
      // Mostly a queue that holds cells: a read there shows an error of a cycle
      obs.active_queues(act);
      if (act.size() != 0 && $urandom_range(99) < 80) q = act[$urandom_range(act.size()-1)];
      if (k < 45 + wm_bias) wm(q, $urandom_range(99) < 40, d);
      else if (k < 55 + wm_bias) wm(WM_BUF, $urandom_range(99) < 40, d);
      else if (k < 90) hist(q, $urandom_range(7), 1'b0, $urandom_range(99) < 50, v);
      else begin
        int unsigned near[$];
        // The bins with an event near the snapshot cycle, then two random queues
        snapshot();
        near = obs.snap_near;
        foreach (near[i]) hist(near[i] / 8, near[i] % 8, 1'b1, 1'b0, v);
        n_near += near.size();
        repeat (2) begin
          q = $urandom_range(env.cfg.total_queues() - 1);
          for (int unsigned b = 0; b < 8; b++) hist(q, b, 1'b1, 1'b0, v);
        end
      end
      repeat ($urandom_range(wm_bias != 0 ? 20 : 200)) @(posedge env.crif.core_clk);
    end
  endtask

  // Incast: the other MAC ports send short frames to port 0 with tvalid held high; port 0's
  // queues grow and are dequeued once per frame time while the reader reads their
  // watermarks (mostly) and snapshots.
  local task incast_phase(int unsigned n);
    bit ok;
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      env.drv[p].gap_mode = ita_mac_driver::GAP_ZERO;
      env.drv[p].mid_gap_pct = 0;
      env.mon[p].ready_pct = 100;
      env.mon[p].pause_en = 1'b0;
    end
    wm_bias = 35;
    traffic_on = 1'b1;
    fork
      reader();
    join_none
    for (int unsigned i = 0; i < n; i++)
      for (int unsigned p = 1; p < env.cfg.nports; p++)
        void'(env.send(ita_seq_fixed::udp_frame(env.new_id(), p, 0, 60 + $urandom_range(60))));
    env.drain(40000, 64'd6_000_000, ok);
    if (!ok) fail("incast: traffic did not drain");
    traffic_on = 1'b0;
    repeat (20000) @(posedge env.crif.core_clk);
    wm_bias = 0;
    settle("incast");
    all_wm("incast, drained", 1'b1);
    all_bins("incast", 1'b1);
  endtask

  local task traffic_phase(string what);
    bit ok;
    random_agents(15);
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      env.mon[p].ready_pct = 15 + $urandom_range(45);
      env.mon[p].pause_long_pct = 10;
      env.mon[p].pause_long = 1500;
    end
    traffic_on = 1'b1;
    fork
      reader();
    join_none
    for (int unsigned i = 0; i < frames; i++) void'(env.send(seq.gen_frame(seq.pick_src())));
    env.drain(40000, 64'd6_000_000, ok);
    if (!ok) fail($sformatf("%s: traffic did not drain", what));
    traffic_on = 1'b0;
    // The reader ends after its current read
    repeat (20000) @(posedge env.crif.core_clk);
    for (int unsigned p = 0; p < env.cfg.nports; p++) env.mon[p].pause_en = 1'b0;
    settle(what);
    all_wm({what, ", drained"}, 1'b1);
    all_bins(what, 1'b1);
  endtask

  virtual task body();
    longint unsigned e[7];
    reset_all(40, 20);
    init();
    obs = env.sb.obs;
    fork
      env.sb.watch_obs(ita_tb_vifs::probe, env.crif);
    join_none
    bs = new();
    bs.floods = 1'b1;
    bs.grp_ports = 9'($urandom) | 9'h001;
    bs.mirror_port = env.cfg.nports - 1;
    bs.mir_port = $urandom_range(env.cfg.nports - 1);
    bs.mir_queue = $urandom_range(env.cfg.nqueues - 1);
    bs.apply(env);
    for (int unsigned i = 0; i < ita_bridge_setup::NUM_VLANS; i++) begin
      int unsigned vid;
      vid = ita_bridge_setup::vid_list(i);
      bs.entry(env, vid, MAC_MIR, ita_pkg::EMD_PORT, 1 + $urandom_range(env.cfg.nports - 2), 1'b1,
               1'b0);
      bs.entry(env, vid, MAC_CPY, ita_pkg::EMD_PORT, $urandom_range(env.cfg.nports - 1), 1'b0,
               1'b1);
      bs.entry(env, vid, MAC_GCPY, ita_pkg::EMD_GROUP, ita_bridge_setup::GROUP_INDEX, 1'b1, 1'b1);
    end
    seq = new(env, bs);
    seq.oversize_pct = 0;
    seq.len_cap = edge_cfg ? 1500 : 600;
    seq.extra_da = '{MAC_MIR, MAC_CPY, MAC_GCPY};
    seq.extra_pct = 20;
    env.mdl.lossy = 1'b1;
    env.cpu.trap_ready_pct = 60;
    // 1.
    reset_values();
    // 2.
    fill_phase();
    // 3. Ascending edges spread over the latencies of the run (E0 above the idle latency of a
    // dequeue, 5 cycles: the queue manager chapter's idle-latency budget)
    e = '{
        6 + $urandom_range(3),
        10 + $urandom_range(5),
        13 + $urandom_range(27),
        41 + $urandom_range(109),
        151 + $urandom_range(449),
        601 + $urandom_range(1399),
        2001 + $urandom_range(3999)
    };
    set_edges(e);
    traffic_phase("phase 3");
    // 4. Out of order, two equal, one zero
    e = '{
        1000 + $urandom_range(2000),
        20 + $urandom_range(100),
        0,
        400 + $urandom_range(400),
        5 + $urandom_range(10),
        0,
        60 + $urandom_range(60)
    };
    e[5] = e[3];
    set_edges(e);
    traffic_phase("phase 4");
    // 5. Incast, reads focused on the queues that are dequeued
    incast_phase(incast);
    check_no_leak();
    env.sb.finish();
    check_counters(1'b0);
    $display(
        "%s: %0d queue and %0d buffer watermark reads, %0d live and %0d snapshot bin reads, %s",
        name, n_wm, n_wm_buf, n_hist, n_snap_rd,
        $sformatf("%0d of them near a snapshot cycle, %0d snapshots, %0d clear-reads", n_near,
                  n_snaps, n_clr));
    $display(
        "%s: model: %0d enqueues, %0d dequeues (%0d in the enqueue's cycle), latency %0d to %s",
        name, obs.enqs, obs.deqs, obs.bypass, obs.lat_min,
        $sformatf("%0d cycles, dequeues per bin %p", obs.lat_max, obs.bin_hits));
    for (int unsigned b = 0; b < 8; b++)
      if (obs.bin_hits[b] == 0) fail($sformatf("no dequeue fell into bin %0d", b));
  endtask
endclass : ita_test_obs_exact
