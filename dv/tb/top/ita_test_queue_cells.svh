// ita_test_queue_cells: a queue's cell count past 32,767 cells (Edge-switch). The queue manager
// chapter: a copy of a multicast frame counts the frame's cells in its own queue, and these
// counts are the occupancy of the buffer manager's admission and of the watermarks; so the
// count, TBL_QM_QUEUE, the watermark and admission follow the occupancy at every reachable
// value, and a table field narrower than the value reads its maximum.
//
// Setup: the bridging configuration without floods, traffic classes zero (every copy in queue
// 0); group A, 16 replication-list entries all for port PA; group B, 16 entries all for port
// PB; a static entry for each group's address in the untagged VLAN. PA and PB paused (pause
// held high from before the first frame). Port 0 sends one frame of LEN bytes at a time
// (9,000 bytes: 141 cells, so 16 copies add 2,256 cells to the queue and 141 to the buffer).
// Round A: ALPHA 0, RESERVE 0 on every queue (read back); 16 frames to group A: 256 copies,
// 36,096 cells in PA's queue 0. Probe A: ALPHA 8 (alpha 2) on that queue, one more frame to
// group A. Round B: ALPHA 10 (alpha 8), RESERVE 0 on every queue; 16 frames to group B. Probe
// B: a reserve on an idle queue (port 0, queue 1) that leaves a shared pool S of about 2,000
// cells, one more frame to group B; then that reserve back to 0. Release both pauses; drain.
// Expected admission: the buffer manager chapter's rule for every copy, from the occupancy
// this test counts (the cells of the copies admitted before it) and the free cells (the
// buffer less the cells of the frames held and of the frame being decided): adm = (occ + n <=
// RESERVE) or ALPHA 0 or occ < S x 2^(ALPHA - 7). Rounds A and B admit every copy; each probe
// puts the threshold between the true occupancy (36,096) and the occupancy less 32,768
// (3,328), so every probe copy is dropped for admission. Each decision is at least
// MARGIN_FRAMES frames' cells from its threshold (checked), so a free count a few cells off
// cannot change it.
// Checks, after each frame (once its copies are enqueued, polled) and after each probe:
// TBL_QM_QUEUE of the queue: packets as expected, cells = the occupancy, at most the field's
// maximum (the field width from the queue manager's table layout in ita_qm_pkg); TBL_OBS_WM of
// the queue: CUR and MAX the occupancy (16-bit fields, the observability chapter); of the
// buffer: CUR the cells held, MAX between the most held and that plus one frame; after each
// probe the replicator's copy drops of the queue (TBL_OBS_MC_CNT) and of DROP_ADMISSION
// (TBL_OBS_MC_DROP_CNT) up by 16. After the drain: every admitted copy delivered byte for byte
// in order (scoreboard; the run is not lossy), no probe copy delivered, both queues 0 packets
// and 0 cells, watermark CUR 0 and MAX still the highest occupancy, buffer CUR 0, every
// counter against the model, no cell leaked. The run fails when an assertion of the design
// fires (the queue manager's a_cells_range among them).
// Lab-min is not run: a queue holds at most one copy per packet descriptor (256) of at most
// 32 cells (2,048 bytes), 8,192 cells, below the count's 32,767.
// Plusargs: +len=N bytes per frame (default 9000), +copies=N list entries (default 16),
// +round_frames=N (default 16).
class ita_test_queue_cells extends ita_test_base;
  localparam bit [47:0] MAC_GA = 48'h02_6a_00_00_00_01;
  localparam bit [47:0] MAC_GB = 48'h02_6b_00_00_00_01;
  localparam int unsigned GRP_A = 5;
  localparam int unsigned GRP_B = 6;
  localparam int unsigned PA = 1;
  localparam int unsigned PB = 2;
  localparam int unsigned WM_BUF = 128;  // TBL_OBS_WM index of the buffer (buf bit 7)
  localparam int unsigned WM_FIELD_MAX = 65535;  // TBL_OBS_WM MAX and CUR: 16 bits
  localparam int unsigned ALPHA_2 = 8;  // alpha = 2^(ALPHA - 7)
  localparam int unsigned ALPHA_8 = 10;
  localparam int unsigned PROBE_S = 2000;  // shared pool left by probe B's reserve
  localparam int unsigned MARGIN_FRAMES = 2;
  int unsigned len;
  int unsigned copies;
  int unsigned round_frames;
  int unsigned ncell;  // cells of one frame
  ita_bridge_setup bs;
  // What this test counts: per queue the occupancy (cells) and packets, the highest
  // occupancy; the buffer's cells held and the most held plus a frame in writing
  longint unsigned occ[int unsigned];
  longint unsigned pkts[int unsigned];
  longint unsigned occ_max[int unsigned];
  longint unsigned held;
  longint unsigned held_max;
  longint unsigned held_max_hi;
  // Admission configuration as written (per queue ALPHA and RESERVE)
  int unsigned alpha[int unsigned];
  longint unsigned reserve[int unsigned];
  longint unsigned min_margin;
  longint unsigned mc_drop_q[int unsigned];  // copies dropped per queue, expected
  longint unsigned mc_drop_adm;
  ita_mdl_expect probes[$];

  function new(ita_cfg_pkg::cfg_t cfg);
    super.new("queue_cells", cfg);
    if (!$value$plusargs("len=%d", len)) len = 9000;
    if (!$value$plusargs("copies=%d", copies)) copies = 16;
    if (!$value$plusargs("round_frames=%d", round_frames)) round_frames = 16;
    ncell       = (len + ita_cfg_pkg::CELL_B - 1) / ita_cfg_pkg::CELL_B;
    held        = 0;
    held_max    = 0;
    held_max_hi = 0;
    min_margin  = '1;
    mc_drop_adm = 0;
  endfunction

  // The buffer manager chapter's admission decision for a request of n cells to a queue
  // holding occ cells, with S shared free cells.
  static function bit adm_rule(longint unsigned occ, longint unsigned n, int unsigned a,
                               longint unsigned rsv, longint unsigned s,
                               output longint unsigned thr);
    bit dyn_ok;
    thr = 0;
    if (a == 0) dyn_ok = 1'b1;
    else if (a <= 10) begin
      thr = (a >= 7) ? (s << (a - 7)) : (s >> (7 - a));
      dyn_ok = occ < thr;
    end else dyn_ok = 1'b0;
    return (occ + n <= rsv) || dyn_ok;
  endfunction

  local task set_adm(int unsigned q, int unsigned a, longint unsigned r);
    env.regs.set_bm_qadm(q, a, int'(r));
    alpha[q]   = a;
    reserve[q] = r;
  endtask

  local task set_adm_all(int unsigned a);
    int unsigned bad;
    for (int unsigned q = 0; q < env.cfg.total_queues(); q++) set_adm(q, a, 0);
    env.regs.check_adm(bad);
    if (bad != 0) fail($sformatf("admission configuration: %0d entries differ", bad));
  endtask

  // Group g: copies entries from list address base, all for port p, untagged.
  local task group(int unsigned g, int unsigned base, int unsigned p, bit [47:0] m);
    ita_mdl_tables::group_t e;
    for (int unsigned i = 0; i < copies; i++) begin
      ita_mdl_tables::rep_t r;
      r = '{port: p, untagged: 1'b1, vid: ita_bridge_setup::VID_UNTAGGED, routed: 0, nhop: 0};
      env.mdl.tbl.rep[base+i] = r;
      env.regs.set_rep(base + i, r);
    end
    e.base = base;
    e.len = copies;
    e.excl_src = 1'b0;
    env.mdl.tbl.group[g] = e;
    env.regs.set_group(g, e);
    bs.entry(env, ita_bridge_setup::VID_UNTAGGED, m, ita_pkg::EMD_GROUP, g);
  endtask

  local function longint unsigned sat(longint unsigned v, longint unsigned mx);
    return (v > mx) ? mx : v;
  endfunction

  // The expected decisions of the copies of one frame to queue q: returns how many are
  // admitted and updates the test's occupancy; the frame's cells count as held while decided.
  local function int unsigned predict(int unsigned q, string where);
    longint unsigned f;
    longint unsigned rsum;
    longint unsigned s;
    int unsigned admitted;
    rsum = 0;
    foreach (reserve[i]) rsum += reserve[i];
    f = env.cfg.ncells - held - ncell;
    s = (f > rsum) ? f - rsum : 0;
    admitted = 0;
    for (int unsigned j = 0; j < copies; j++) begin
      longint unsigned thr;
      bit adm;
      adm = adm_rule(occ[q], ncell, alpha[q], reserve[q], s, thr);
      if (alpha[q] != 0 && alpha[q] <= 10) begin
        longint unsigned m;
        m = (occ[q] > thr) ? occ[q] - thr : thr - occ[q];
        if (m < min_margin) min_margin = m;
      end
      if (adm) begin
        admitted++;
        occ[q] += ncell;
        pkts[q]++;
        if (occ[q] > occ_max[q]) occ_max[q] = occ[q];
      end
    end
    if (held + ncell > held_max_hi) held_max_hi = held + ncell;
    if (admitted != 0) held += ncell;
    if (held > held_max) held_max = held;
    if (admitted != copies)
      $display(
          "%s: %s: %0d of %0d copies admitted by the rule (S %0d cells, occupancy %0d)",
          name,
          where,
          admitted,
          copies,
          s,
          occ[q]
      );
    return admitted;
  endfunction

  local function ita_frame frame_to(bit [47:0] da);
    ita_frame f;
    f = ita_seq_fixed::udp_frame(env.new_id(), 0, PA, len);
    for (int unsigned b = 0; b < 6; b++) f.data[b] = da >> (8 * (5 - b));
    f.stack_name = "to a group of one port";
    return f;
  endfunction

  // The queue's packets as TBL_QM_QUEUE gives them, polled until they are n (or a limit).
  local task wait_pkts(int unsigned q, longint unsigned n, string where);
    ita_qm_pkg::qm_ta_queue_t t;
    bit [127:0] d;
    for (int unsigned i = 0; i < 200; i++) begin
      env.regs.ta_read(ita_pkg::TBL_QM_QUEUE, q, d);
      t = ita_qm_pkg::qm_ta_queue_t'(d);
      if (longint'(t.pkts) == n) return;
      repeat (200) @(posedge env.crif.core_clk);
    end
    fail($sformatf("%s: queue %0d holds %0d packets, %0d expected", where, q, t.pkts, n));
  endtask

  // TBL_QM_QUEUE and TBL_OBS_WM of queue q and the buffer against the test's counts.
  local task check_queue(int unsigned q, string where);
    ita_qm_pkg::qm_ta_queue_t t;
    bit [127:0] d;
    longint unsigned cmax;
    longint unsigned wmax;
    longint unsigned wcur;
    repeat (50) @(posedge env.crif.core_clk);
    env.regs.ta_read(ita_pkg::TBL_QM_QUEUE, q, d);
    t = ita_qm_pkg::qm_ta_queue_t'(d);
    cmax = (longint'(1) << $bits(t.cells)) - 1;
    $display("%s: %s: queue %0d: TBL_QM_QUEUE %0d packets %0d cells; occupancy %0d cells", name,
             where, q, t.pkts, t.cells, occ[q]);
    if (longint'(t.pkts) != pkts[q])
      fail($sformatf("%s: TBL_QM_QUEUE %0d: %0d packets, %0d expected", where, q, t.pkts, pkts[q]));
    if (longint'(t.cells) != sat(occ[q], cmax))
      fail($sformatf(
           "%s: TBL_QM_QUEUE %0d: %0d cells, expected %0d (occupancy %0d, field maximum %0d)",
           where,
           q,
           t.cells,
           sat(
               occ[q], cmax
           ),
           occ[q],
           cmax
           ));
    env.regs.ta_read(ita_pkg::TBL_OBS_WM, q, d);
    wmax = d[15:0];
    wcur = d[31:16];
    if (wcur != sat(occ[q], WM_FIELD_MAX) || wmax != sat(occ_max[q], WM_FIELD_MAX))
      fail($sformatf(
           "%s: TBL_OBS_WM %0d: CUR %0d MAX %0d, expected CUR %0d MAX %0d",
           where,
           q,
           wcur,
           wmax,
           sat(
               occ[q], WM_FIELD_MAX
           ),
           sat(
               occ_max[q], WM_FIELD_MAX
           )
           ));
    env.regs.ta_read(ita_pkg::TBL_OBS_WM, WM_BUF, d);
    wmax = d[15:0];
    wcur = d[31:16];
    if (wcur != held || wmax < held_max || wmax > held_max_hi)
      fail($sformatf(
           "%s: TBL_OBS_WM buffer: CUR %0d MAX %0d, expected CUR %0d MAX %0d to %0d",
           where,
           wcur,
           wmax,
           held,
           held_max,
           held_max_hi
           ));
  endtask

  // The replicator's copy drops of queue q and of DROP_ADMISSION against the expected ones.
  local task check_mc_drops(int unsigned q, string where);
    longint unsigned pk;
    longint unsigned by;
    for (int unsigned i = 0; i < 50; i++) begin
      env.regs.read_cnt(ita_pkg::table_id_e'(env.regs.TBL_OBS_MC_CNT), env.regs.mc_cnt_index(1, q),
                        pk, by);
      if (pk >= mc_drop_q[q]) break;
      repeat (200) @(posedge env.crif.core_clk);
    end
    if (pk != mc_drop_q[q])
      fail($sformatf("%s: %0d copies to queue %0d dropped, %0d expected", where, pk, q, mc_drop_q[q]
           ));
    env.regs.read_cnt(ita_pkg::table_id_e'(env.regs.TBL_OBS_MC_DROP_CNT), ita_pkg::DROP_ADMISSION,
                      pk, by);
    if (pk != mc_drop_adm)
      fail($sformatf("%s: %0d copies dropped for admission, %0d expected", where, pk, mc_drop_adm));
  endtask

  // Sends one frame to group address m of queue q and checks the state once it is decided.
  local task one_frame(bit [47:0] m, int unsigned q, string where, bit probe);
    ita_mdl_expect x;
    int unsigned admitted;
    longint unsigned dropped;
    admitted = predict(q, where);
    x = env.send(frame_to(m));
    if (probe) begin
      x.may_lose = 1'b1;
      foreach (x.copies[j]) x.copies[j].may_lose = 1'b1;
      probes.push_back(x);
    end
    if (probe && admitted != 0)
      fail($sformatf("%s: the rule admits %0d copies of the probe", where, admitted));
    if (!probe && admitted != copies)
      fail($sformatf("%s: the rule admits %0d copies, not every one", where, admitted));
    dropped = copies - admitted;
    mc_drop_q[q] += dropped;
    mc_drop_adm += dropped;
    while (!env.drivers_idle()) @(posedge env.crif.core_clk);
    repeat (500) @(posedge env.crif.core_clk);
    wait_pkts(q, pkts[q], where);
    if (dropped != 0) begin
      check_mc_drops(q, where);
      // A frame whose every copy was dropped is released: its cells go back to the free
      // lists one per cycle at best (the buffer manager chapter, "Freeing").
      repeat (4 * ncell) @(posedge env.crif.core_clk);
    end
    check_queue(q, where);
  endtask

  local task round(string r, bit [47:0] m, int unsigned q);
    for (int unsigned i = 0; i < round_frames; i++)
      one_frame(m, q, $sformatf("round %s frame %0d", r, i), 1'b0);
  endtask

  virtual task body();
    bit ok;
    int unsigned qa;
    int unsigned qb;
    int unsigned qspare;
    if (!edge_cfg) begin
      fail("Edge-switch only: a queue of this configuration cannot hold more than 32,767 cells");
      return;
    end
    reset_all(40, 20);
    init();
    qa = env.cfg.qid(PA, 0);
    qb = env.cfg.qid(PB, 0);
    qspare = env.cfg.qid(0, 1);
    for (int unsigned q = 0; q < env.cfg.total_queues(); q++) begin
      occ[q] = 0;
      pkts[q] = 0;
      occ_max[q] = 0;
      mc_drop_q[q] = 0;
    end
    bs = new();
    bs.hosts_per_port = 1;
    bs.randomize_tc = 1'b0;
    bs.write_maps = 1'b0;
    bs.apply(env);
    group(GRP_A, 0, PA, MAC_GA);
    group(GRP_B, copies, PB, MAC_GB);
    if (bs.not_installed != 0) fail("a MAC entry found no place");
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      env.mon[p].ready_pct = 100;
      env.mon[p].pause_en  = 1'b0;
      env.drv[p].gap_mode  = ita_mac_driver::GAP_ZERO;
    end
    env.mon[PA].pause_hold = 1'b1;
    env.mon[PB].pause_hold = 1'b1;
    env.mdl.lossy = 1'b0;
    env.read_mc = 1'b1;
    // Let the held pause reach the scheduler before the first frame
    repeat (100) @(posedge env.crif.core_clk);
    $display("%s: %0d-byte frames, %0d cells each, %0d copies per frame to one queue", name, len,
             ncell, copies);
    set_adm_all(0);
    round("A", MAC_GA, qa);
    set_adm(qa, ALPHA_2, 0);
    one_frame(MAC_GA, qa, "probe A (alpha 2 on the queue)", 1'b1);
    set_adm_all(ALPHA_8);
    round("B", MAC_GB, qb);
    begin
      longint unsigned f;
      f = env.cfg.ncells - held - ncell;
      set_adm(qspare, ALPHA_8, (f > PROBE_S) ? f - PROBE_S : 0);
    end
    one_frame(MAC_GB, qb, "probe B (alpha 8, a reserve elsewhere)", 1'b1);
    set_adm(qspare, ALPHA_8, 0);
    $display("%s: nearest decision to its threshold: %0d cells", name, min_margin);
    if (min_margin < MARGIN_FRAMES * ncell)
      fail($sformatf("a decision lies %0d cells from its threshold", min_margin));
    if (env.sb.received != 0)
      fail($sformatf("%0d frames left through paused ports", env.sb.received));
    env.mon[PA].pause_hold = 1'b0;
    env.mon[PB].pause_hold = 1'b0;
    env.drain(20000, 64'd2_500_000, ok);
    if (!ok) fail("traffic did not drain");
    foreach (occ[q]) begin
      occ[q]  = 0;
      pkts[q] = 0;
    end
    held = 0;
    check_queue(qa, "after the drain");
    check_queue(qb, "after the drain");
    check_no_leak();
    env.sb.finish();
    check_counters(1'b0);
    foreach (probes[i])
      if (probes[i].received_copies() != 0)
        fail($sformatf(
             "%s: %0d probe copies delivered", probes[i].brief(), probes[i].received_copies()));
    $display("%s: %0d copies delivered, %0d expected", name, env.sb.received,
             2 * round_frames * copies);
    if (env.sb.received != 2 * round_frames * copies)
      fail($sformatf(
           "%0d copies delivered, %0d expected", env.sb.received, 2 * round_frames * copies));
    measure("queue_cells_highest_occupancy", occ_max[qa] > occ_max[qb] ? occ_max[qa] : occ_max[qb],
            "cells");
  endtask
endclass : ita_test_queue_cells
