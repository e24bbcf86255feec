// ita_test_trace_copies: the packet tracer (chapter "Packet tracer") with traced frames of the
// most copies, back to back, against the model's records (ita_mdl_trace).
//
// Setup: the bridging setup without flood groups; group G_ALL lists every port once, the CPU
// port included, untagged; group G_LONG fills the replication list (CFG.REP_ENTRIES entries
// on Lab-min, LONG_EDGE on the Edge-switch, see below), every port in turn. MAC entries to
// both groups with the mirror and copy-to-CPU flags, so a frame to G_ALL has the ports + 1
// list copies plus the mirror copy plus the CPU copy (Lab-min 7, Edge-switch 11), a frame to
// G_LONG the list's length + 2 (Lab-min 34, the configuration's largest: the chapter's
// REP_ENTRIES + 2; Edge-switch 98). The mirror copy goes to a random MAC port and queue.
// Traced frames are CPU inject frames in pipeline mode, acting as random MAC ports, sent back
// to back on the inject port; background: bg known-unicast frames between MAC ports per traced
// frame, with random gaps. Batches (the tracer cleared before each):
// 1. G_ALL, stop mode, as many frames as the record RAM holds (Lab-min 1, Edge-switch 8):
//    WPTR and WRITTEN the predicted records, LOST_FULL and LOST_BUSY 0, COMPLETE the
//    records with LAST; every record equal to the model's (compare: per frame, TS order
//    along the stages, cells and sojourn); the slots in slot order (TS, then stage); each
//    enqueued copy's ENQ record one cycle after its MCR record.
//    Then one frame to G_LONG in the same way where its records fit (Edge-switch; on Lab-min
//    they do not, batch 3 covers it).
// 2. G_ALL, stop mode, back to back past the record RAM (Lab-min 4 frames, Edge-switch 16):
//    FULL, WRITTEN the slots, LOST_FULL the rest, LOST_BUSY 0, COMPLETE every LAST record;
//    every record read equal to a predicted one, slot order.
// 3. G_LONG, wrap mode, back to back (2 frames): WRAPPED, WRITTEN every predicted record,
//    LOST_FULL and LOST_BUSY 0, COMPLETE, WPTR; the slots read from WPTR round equal
//    predicted records and are in slot order.
// 4. No traced frame waits (chapter: the tracer holds no frame): pause held on one MAC port
//    that G_ALL lists, one traced frame to G_ALL, then a second one: the second frame's ING
//    record reaches the tracer before the first frame's TX record of the paused port (whose
//    copy waits in its queue); pause released, drained, every record against the model (wrap
//    mode: on Lab-min the two frames' 80 records exceed the 64 slots, the newest are read).
// Copies of one frame to one port and queue (the longest list names every port several
// times) leave records the model cannot tell apart; they are matched in TS order
// (ita_mdl_trace::compare, pick).
// After every batch the interrupt status bit IRQ_OBS_TRACE is set (records with LAST).
// At the end every copy the model predicts enqueued has left the switch (scoreboard) and the
// counters equal the model's (strict: no drop is expected).
// Not covered here: the Edge-switch's largest frame (REP_ENTRIES = 4,096 list entries, about
// 20,000 records; writing the list through table access alone would take longer than the
// run): G_LONG has LONG_EDGE = 96 entries there (its 495 records fit the 512 slots).
// Plusargs: +seed, +bg=N background frames per traced frame (default 3).
class ita_test_trace_copies extends ita_test_base;
  localparam bit [47:0] MAC_ALL = 48'h02_a1_00_00_00_01;
  localparam bit [47:0] MAC_LONG = 48'h02_a2_00_00_00_01;
  localparam int unsigned LONG_EDGE = 96;
  localparam int unsigned IRQ_TRACE_BIT = 13;

  int unsigned slots;
  int unsigned g_all;
  int unsigned g_long;
  int unsigned long_len;
  int unsigned bg;
  ita_bridge_setup bs;
  int unsigned next_trace_id;
  ita_mdl_expect traced[$];
  longint unsigned recs_checked;

  function new(ita_cfg_pkg::cfg_t cfg);
    super.new("trace_copies", cfg);
    next_trace_id = 1;
    recs_checked  = 0;
    if (!$value$plusargs("bg=%d", bg)) bg = 3;
  endfunction

  local task trc_ctrl(bit en, bit wrap, bit clr);
    bit [127:0] d;
    d = '0;
    d[0] = en;
    d[1] = wrap;
    d[8] = clr;
    env.regs.ta_write(ita_pkg::TBL_OBS_TRC_CTRL, 0, d);
  endtask

  local task trc_status(output bit [127:0] st, output bit [31:0] complete);
    bit [127:0] d;
    env.regs.ta_read(ita_pkg::TBL_OBS_TRC_CTRL, 1, st);
    env.regs.ta_read(ita_pkg::TBL_OBS_TRC_CTRL, 2, d);
    complete = d[31:0];
  endtask

  // Reads n slots from slot first on (round the RAM); a slot that is not VALID is a fault.
  local task read_records(int unsigned first, int unsigned n, ref ita_mdl_trace_rec got[$]);
    got.delete();
    for (int unsigned i = 0; i < n; i++) begin
      bit [127:0] d;
      bit err;
      int unsigned s;
      s = (first + i) % slots;
      env.regs.ta_access(ita_pkg::TBL_OBS_TRC_REC, s, 1'b0, 1'b0, '0, d, err, 1'b0, 1'b0);
      if (!d[85]) begin
        fail($sformatf("trace slot %0d reads VALID 0", s));
        continue;
      end
      got.push_back(ita_mdl_trace_rec::from_word(d, s));
    end
  endtask

  // A traced inject frame to da, acting as a random MAC port.
  local function ita_frame traced_frame(bit [47:0] da);
    ita_frame f;
    int unsigned as_p;
    as_p = $urandom_range(env.cfg.nports - 1);
    f = ita_seq_fixed::udp_frame(env.new_id(), as_p, (as_p + 1) % env.cfg.nports,
                                 60 + $urandom_range(100));
    for (int unsigned i = 0; i < 6; i++) f.data[i] = da[47-8*i-:8];
    f.src_port  = env.cfg.cpu_port;
    f.inj_mode  = ita_pkg::INJ_PIPELINE;
    f.inj_port  = as_p;
    f.inj_queue = 0;
    f.trace     = 1'b1;
    f.trace_id  = next_trace_id;
    next_trace_id++;
    return f;
  endfunction

  // The read records against the model's of the frames xs (subset: model records without a
  // read record are no fault) and the slot order; with mcr_enq the MCR-to-ENQ cycle too.
  local function void check_records(string what, ita_mdl_expect xs[$], ita_mdl_trace_rec got[$],
                                    bit subset, bit mcr_enq, ita_mdl_trace::pick_e pick);
    ita_mdl_trace_rec by_id[int unsigned][$];
    int unsigned ids[int unsigned];
    string msgs[$];
    foreach (got[i]) by_id[got[i].id].push_back(got[i]);
    foreach (xs[i]) begin
      ita_mdl_trace_rec exp[$];
      ita_mdl_trace_rec g[$];
      string m[$];
      int unsigned bad;
      env.mdl.trc.records(xs[i], exp);
      ids[xs[i].frm.trace_id] = 1;
      if (by_id.exists(xs[i].frm.trace_id)) g = by_id[xs[i].frm.trace_id];
      bad = env.mdl.trc.compare(exp, g, m, pick);
      if (mcr_enq) bad += env.mdl.trc.check_mcr_enq(exp, m);
      recs_checked += g.size();
      foreach (m[k]) begin
        if (subset && m[k].substr(0, 19) == "no read record equal") begin
          bad--;
          continue;
        end
        $display("%s: %s: trace id %0d: %s", name, what, xs[i].frm.trace_id, m[k]);
      end
      if (bad != 0)
        fail($sformatf("%s: trace id %0d: %0d record faults", what, xs[i].frm.trace_id, bad));
    end
    foreach (by_id[id])
    if (!ids.exists(id))
      fail($sformatf(
           "%s: %0d records with trace id %0d, no frame of the batch", what, by_id[id].size(), id));
    if (env.mdl.trc.check_slot_order(got, msgs) != 0) begin
      foreach (msgs[k]) $display("%s: %s: %s", name, what, msgs[k]);
      fail($sformatf("%s: records not in slot order", what));
    end
  endfunction

  local function void count_records(ita_mdl_expect xs[$], output int unsigned n,
                                    output int unsigned nlast);
    n = 0;
    nlast = 0;
    foreach (xs[i]) begin
      ita_mdl_trace_rec exp[$];
      env.mdl.trc.records(xs[i], exp);
      n += exp.size();
      foreach (exp[j]) if (exp[j].last) nlast++;
    end
  endfunction

  // Sends nfr traced frames to da back to back and drains; the tracer in mode wrap, cleared.
  local task send_batch(string what, bit [47:0] da, int unsigned nfr, bit wrap,
                        ref ita_mdl_expect xs[$]);
    bit ok;
    trc_ctrl(1'b1, wrap, 1'b1);
    env.regs.write_reg(ita_regs_pkg::REG_IRQ_STATUS, 32'd1 << IRQ_TRACE_BIT);
    xs.delete();
    for (int unsigned i = 0; i < nfr; i++) begin
      ita_mdl_expect x;
      repeat (bg) void'(env.send(background()));
      x = env.send(traced_frame(da));
      xs.push_back(x);
      traced.push_back(x);
    end
    env.drain(20000, 64'd3_000_000, ok);
    if (!ok) fail($sformatf("%s: traffic did not drain", what));
  endtask

  local task check_status(string what, ita_mdl_expect xs[$], int unsigned mode,
                          output bit [127:0] st);
    int unsigned total;
    int unsigned nlast;
    bit [31:0] complete;
    bit [31:0] irq;
    count_records(xs, total, nlast);
    trc_status(st, complete);
    env.regs.read_reg(ita_regs_pkg::REG_IRQ_STATUS, irq);
    $display("%s: %s: %0d traced frames, %0d records predicted (%0d with LAST); WPTR %0d %s%s%s",
             name, what, xs.size(), total, nlast, st[15:0],
             $sformatf("WRITTEN %0d LOST_FULL %0d LOST_BUSY %0d COMPLETE %0d", st[63:32],
                       st[95:64], st[127:96], complete), st[16] ? " WRAPPED" : "",
             st[17] ? " FULL" : "");
    if (st[127:96] != 0) fail($sformatf("%s: LOST_BUSY %0d", what, st[127:96]));
    if (complete != nlast)
      fail($sformatf("%s: COMPLETE %0d, predicted %0d", what, complete, nlast));
    if (!irq[IRQ_TRACE_BIT]) fail($sformatf("%s: IRQ_OBS_TRACE not set", what));
    case (mode)
      0:
      if (total > slots || st[63:32] != total || st[95:64] != 0 || st[16] ||
          st[15:0] != total % slots || st[17] != (total == slots))
        fail($sformatf("%s: status differs from %0d records written", what, total));
      1:
      if (total <= slots || !st[17] || st[63:32] != slots || st[95:64] != total - slots || st[16])
        fail($sformatf(
             "%s: stop mode: status differs from %0d records, %0d slots", what, total, slots));
      default:
      if (total <= slots || !st[16] || st[17] || st[63:32] != total || st[95:64] != 0 ||
          st[15:0] != total % slots)
        fail($sformatf(
             "%s: wrap mode: status differs from %0d records, %0d slots", what, total, slots));
    endcase
  endtask

  // A known-unicast frame between two MAC ports (hosts of the bridging setup).
  local function ita_frame background();
    int unsigned src;
    int unsigned dst;
    src = $urandom_range(env.cfg.nports - 1);
    dst = (src + 1 + $urandom_range(env.cfg.nports - 2)) % env.cfg.nports;
    return ita_seq_fixed::udp_frame(env.new_id(), src, dst, 60 + $urandom_range(300));
  endfunction

  // Frames to da whose records fit n slots.
  local function int unsigned frames_fit(int unsigned n, bit [47:0] da);
    ita_mdl_expect xs[$];
    int unsigned total;
    int unsigned nlast;
    ita_mdl_expect x;
    x = env.mdl.predict(traced_frame(da));
    next_trace_id--;
    xs.push_back(x);
    count_records(xs, total, nlast);
    return n / total;
  endfunction

  // Batch 4: a paused port holds a copy of the first frame; the second frame is not held.
  local task paused_batch();
    ita_mdl_expect xs[$];
    ita_mdl_trace_rec got[$];
    ita_mdl_trace_rec by_id[int unsigned][$];
    bit [127:0] st;
    bit [31:0] complete;
    bit ok;
    int unsigned pp;
    bit [31:0] ing2;
    bit [31:0] tx1;
    bit have_ing2;
    bit have_tx1;
    pp = $urandom_range(env.cfg.nports - 1);
    env.mon[pp].pause_en = 1'b0;
    env.mon[pp].pause_hold = 1'b1;
    repeat (env.mon[pp].pause_gap_max + env.mon[pp].pause_short_max + 500)
      @(posedge env.mon[pp].vif.clk);
    // Wrap mode: the two frames' records may exceed the slots (Lab-min); the newest are kept
    trc_ctrl(1'b1, 1'b1, 1'b1);
    env.regs.write_reg(ita_regs_pkg::REG_IRQ_STATUS, 32'd1 << IRQ_TRACE_BIT);
    xs.push_back(env.send(traced_frame(MAC_ALL)));
    // The second frame once the first one's copies are queued
    repeat (3000) @(posedge env.crif.core_clk);
    xs.push_back(env.send(traced_frame(MAC_ALL)));
    foreach (xs[i]) traced.push_back(xs[i]);
    repeat (3000) @(posedge env.crif.core_clk);
    env.mon[pp].pause_hold = 1'b0;
    env.drain(20000, 64'd3_000_000, ok);
    if (!ok) fail("paused port: traffic did not drain");
    begin
      int unsigned total;
      int unsigned nlast;
      count_records(xs, total, nlast);
      check_status("paused port", xs, (total > slots) ? 2 : 0, st);
      if (total > slots) read_records(st[15:0], slots, got);
      else read_records(0, st[15:0], got);
      check_records("paused port", xs, got, total > slots, 1'b1,
                    (total > slots) ? ita_mdl_trace::PICK_NEWEST : ita_mdl_trace::PICK_OLDEST);
    end
    // The second frame's ING record against the first frame's TX record of the paused port
    have_ing2 = 1'b0;
    have_tx1  = 1'b0;
    foreach (got[i]) begin
      if (got[i].id == xs[1].frm.trace_id && got[i].stage == ita_pkg::TRC_ING) begin
        ing2 = got[i].ts;
        have_ing2 = 1'b1;
      end
      if (got[i].id == xs[0].frm.trace_id && got[i].stage == ita_pkg::TRC_TX) begin
        ita_pkg::trc_tx_t t;
        t = got[i].data[$bits(ita_pkg::trc_tx_t)-1:0];
        if (int'(t.port) == int'(pp)) begin
          tx1 = got[i].ts;
          have_tx1 = 1'b1;
        end
      end
    end
    $display(
        "%s: paused port %0d: second frame's ING record at %0d, first frame's TX record %s %0d",
        name, pp, ing2, "of the paused port at", tx1);
    if (!have_ing2 || !have_tx1)
      fail(
          "paused port: the second frame's ING or the first frame's TX record of the port missing");
    else if (ing2 >= tx1)
      fail("paused port: the second traced frame waited for the first frame's paused copy");
  endtask

  virtual task body();
    ita_mdl_expect xs[$];
    ita_mdl_trace_rec got[$];
    bit [127:0] st;
    int unsigned n;
    reset_all(40, 20);
    init();
    slots = env.cfg.cfg.TRACE_RECORDS;
    bs = new();
    bs.floods = 1'b0;
    bs.mir_port = $urandom_range(env.cfg.nports - 1);
    bs.mir_queue = $urandom_range(env.cfg.nqueues - 1);
    bs.apply(env);
    // The two groups (below)
    long_len = edge_cfg ? LONG_EDGE : env.cfg.cfg.REP_ENTRIES;
    g_all = env.cfg.cfg.NGROUPS - 1;
    g_long = env.cfg.cfg.NGROUPS - 2;
    begin
      ita_mdl_tables::group_t g;
      ita_mdl_tables::rep_t   e;
      // G_LONG at list entries 0 .. long_len - 1, G_ALL overlapping its first entries: a
      // group is a window of the list (base, len), so G_ALL uses entries 0 .. cpu_port,
      // which name the ports 0 .. cpu_port in order
      for (int unsigned a = 0; a < long_len; a++) begin
        e = '{
            port: a % (env.cfg.cpu_port + 1),
            untagged: 1'b1,
            vid: ita_bridge_setup::VID_UNTAGGED,
            routed: 0,
            nhop: 0
        };
        env.mdl.tbl.rep[a] = e;
        env.regs.set_rep(a, e);
      end
      g = '{base: 0, len: long_len, excl_src: 1'b0};
      env.mdl.tbl.group[g_long] = g;
      env.regs.set_group(g_long, g);
      g = '{base: 0, len: env.cfg.cpu_port + 1, excl_src: 1'b0};
      env.mdl.tbl.group[g_all] = g;
      env.regs.set_group(g_all, g);
    end
    bs.entry(env, ita_bridge_setup::VID_UNTAGGED, MAC_ALL, ita_pkg::EMD_GROUP, g_all, 1'b1, 1'b1);
    bs.entry(env, ita_bridge_setup::VID_UNTAGGED, MAC_LONG, ita_pkg::EMD_GROUP, g_long, 1'b1, 1'b1);
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      env.mon[p].ready_pct = 100;
      env.mon[p].pause_en  = 1'b0;
      env.drv[p].gap_mode  = ita_mac_driver::GAP_RANDOM;
      env.drv[p].idle_max  = edge_cfg ? 24 : 96;
    end
    env.cpu.trap_ready_pct = 100;
    env.mdl.lossy = 1'b0;
    // 1. Fits the record RAM
    n = frames_fit(slots, MAC_ALL);
    if (n == 0) fail("a frame to G_ALL leaves more records than the record RAM holds");
    send_batch("batch 1", MAC_ALL, n, 1'b0, xs);
    check_status("batch 1", xs, 0, st);
    read_records(0, st[15:0] == 0 && st[17] ? slots : st[15:0], got);
    check_records("batch 1", xs, got, 1'b0, 1'b1, ita_mdl_trace::PICK_OLDEST);
    if (frames_fit(slots, MAC_LONG) > 0) begin
      send_batch("batch 1, longest list", MAC_LONG, 1, 1'b0, xs);
      check_status("batch 1, longest list", xs, 0, st);
      read_records(0, st[15:0] == 0 && st[17] ? slots : st[15:0], got);
      check_records("batch 1, longest list", xs, got, 1'b0, 1'b1, ita_mdl_trace::PICK_OLDEST);
    end
    // 2. Past the record RAM, stop mode
    send_batch("batch 2", MAC_ALL, 4 * (n + 1 > 4 ? 4 : n + 1), 1'b0, xs);
    check_status("batch 2", xs, 1, st);
    read_records(0, slots, got);
    check_records("batch 2", xs, got, 1'b1, 1'b0, ita_mdl_trace::PICK_OLDEST);
    // 3. The longest list, wrap mode
    send_batch("batch 3", MAC_LONG, 2, 1'b1, xs);
    check_status("batch 3", xs, 2, st);
    read_records(st[15:0], slots, got);
    check_records("batch 3", xs, got, 1'b1, 1'b0, ita_mdl_trace::PICK_NEWEST);
    // 4. A paused port
    paused_batch();
    $display("%s: %0d records read and compared", name, recs_checked);
    env.sb.finish();
    foreach (traced[i])
      foreach (traced[i].copies[c]) begin
        ita_mdl_copy cp;
        cp = traced[i].copies[c];
        if (cp.delivered() && cp.state != ita_mdl_copy::CS_RECEIVED)
          fail($sformatf("traced frame %0d: %s not received", traced[i].frm.trace_id, cp.brief()));
      end
    check_counters(1'b1);
  endtask
endclass : ita_test_trace_copies
