// ita_test_cap_join: the capture buffer (chapter "Observability unit", section "Capture
// buffer", "How many spare slots") with many matching frames waiting for their join at once,
// against the model (ita_mdl_capture).
//
// Setup: the bridging setup without flood groups; group G_MC, reached by MAC_MC, lists the
// MAC ports in turn, untagged, over the whole replication list on Lab-min (32 entries) and 64
// entries on the Edge-switch. Traffic: short frames (60 to 100 bytes) from every MAC port in
// bursts with tvalid held high (GAP_ZERO), three in four to MAC_MC, the others known unicast.
// The replicator takes a frame's copies at its own rate, its frame FIFO fills, and the join
// waits (chapter "Buffer manager", join): the frames behind it wait with their parser
// credits, up to DESC_CREDITS (32) of them between the parser and the join. Bursts are short
// enough for the ingress FIFOs, so no frame is lost before the parser; copies can be dropped
// for lack of packet descriptors (Lab-min: 256), which the scoreboard reconciles with the
// counters (untimed drops). The frames parsed and not yet joined are counted from the
// probe (parse results at the resolver against joins of the buffer manager) and the run
// requires the highest count to exceed 8, the spare slots Lab-min had before (a count of
// frames past the parse result, a lower bound of those holding a slot).
// Rounds (the capture buffer cleared before each):
// 1. Wrap, word 0 with mask zero (every frame matches): MATCHED = WRITTEN = the frames sent,
//    NOREC_SLOT 0, NOREC_FULL 0, WRAPPED; every entry VALID, holding SEQ of the newest
//    MATCHED (entry e: SEQ = e modulo the entries), each SEQ once (no gap), its bytes those
//    of a distinct frame of the round and its metadata the model's for that frame.
// 2. One-shot, the same trigger: STOPPED, WRITTEN the entries, NOREC_FULL the rest,
//    NOREC_SLOT 0; entry e holds SEQ e; bytes and metadata as in 1.
// 3. Wrap, and the trigger changed while frames are in flight (word 1 = action ACT_GROUP
//    written and WORD_EN moved from word 0 to word 1 in the middle of the bursts): NOREC_SLOT
//    0, WRITTEN = MATCHED, MATCHED between the group frames and the frames sent; every entry
//    a distinct frame of the round with the model's metadata but WORDS, which is 0001 or
//    (for a group frame) 0010.
// At the end the counters are reconciled with the model's (copy drops of untimed reasons), no
// cell leaked.
// On the Edge-switch (256 entries) the bytes of every fourth entry are read in full, of the
// others the first 48 bytes.
// Plusargs: +burst=N frames per port and burst (default 12), +bursts=N per round (default 4).
class ita_test_cap_join extends ita_test_base;
  localparam bit [47:0] MAC_MC = 48'h02_a3_00_00_00_01;
  int unsigned burst;
  int unsigned bursts;
  int unsigned nent;
  int unsigned nwords;
  int unsigned g_mc;
  ita_bridge_setup bs;
  ita_mdl_capture cap;
  int unsigned in_flight;
  int unsigned in_flight_max;
  longint unsigned entries_checked;

  function new(ita_cfg_pkg::cfg_t cfg);
    super.new("cap_join", cfg);
    if (!$value$plusargs("burst=%d", burst)) burst = 12;
    if (!$value$plusargs("bursts=%d", bursts)) bursts = 4;
    in_flight = 0;
    in_flight_max = 0;
    entries_checked = 0;
  endfunction

  // Frames parsed (parse result at the resolver) and not yet joined.
  local task watch_join();
    forever begin
      @(posedge env.crif.core_clk);
      if (!env.core_mon.vif.rst_n) begin
        in_flight = 0;
        continue;
      end
      if (env.core_mon.vif.res_vld) in_flight++;
      if (env.core_mon.vif.cap_joined) begin
        if (in_flight == 0) fail("a join without a frame parsed before it");
        else in_flight--;
      end
      if (in_flight > in_flight_max) in_flight_max = in_flight;
    end
  endtask

  local task write_word(int unsigned w);
    ita_mdl_capture::word_t t;
    bit [127:0] parts[8];
    t = cap.trig[w];
    parts = '{t.small_v, t.small_m, t.mac_v, t.mac_m, t.ips_v, t.ips_m, t.ipd_v, t.ipd_m};
    for (int unsigned p = 0; p < 8; p++)
      env.regs.ta_write(ita_pkg::TBL_OBS_CAP_CFG, 16 + 8 * w + p, parts[p]);
  endtask

  local task cap_ctrl(bit en, bit wrap, bit [3:0] wen, bit clear);
    bit [127:0] d;
    d = '0;
    d[0] = en;
    d[1] = wrap;
    d[7:4] = wen;
    d[8] = clear;
    env.regs.ta_write(ita_pkg::TBL_OBS_CAP_CFG, 0, d);
  endtask

  local function ita_frame gen_frame(int unsigned src);
    ita_frame f;
    int unsigned dst;
    dst = (src + 1 + $urandom_range(env.cfg.nports - 2)) % env.cfg.nports;
    f   = ita_seq_fixed::udp_frame(env.new_id(), src, dst, 60 + $urandom_range(40));
    if ($urandom_range(3) != 0) for (int unsigned i = 0; i < 6; i++) f.data[i] = MAC_MC[47-8*i-:8];
    return f;
  endfunction

  // Bursts of frames on every MAC port; with change, the trigger is changed after half of
  // them (while frames are in flight).
  local task traffic(ref ita_mdl_expect xs[$], input bit change);
    bit ok;
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      env.drv[p].gap_mode = ita_mac_driver::GAP_ZERO;
      env.drv[p].mid_gap_pct = 0;
    end
    for (int unsigned b = 0; b < bursts; b++) begin
      for (int unsigned i = 0; i < burst; i++)
      for (int unsigned p = 0; p < env.cfg.nports; p++) xs.push_back(env.send(gen_frame(p)));
      if (change && b == bursts / 2) begin
        // Wait until frames wait at the join, then move the trigger to word 1
        repeat (200) @(posedge env.crif.core_clk);
        cap.trig[1] = '{default: '0};
        cap.trig[1].small_v[ita_mdl_capture::SF_ACTION+:2] = ita_pkg::ACT_GROUP;
        cap.trig[1].small_m[ita_mdl_capture::SF_ACTION+:2] = '1;
        write_word(1);
        cap_ctrl(1'b1, 1'b1, 4'b0010, 1'b0);
      end
      env.drain(20000, 64'd3_000_000, ok);
      if (!ok) fail("traffic did not drain");
    end
  endtask

  // Reads every entry and checks it against the frames of the round (see the header).
  local task check_entries(string what, ita_mdl_expect xs[$], bit [127:0] st, bit wrap,
                           bit changed);
    int unsigned matched;
    int unsigned first_seq;
    int unsigned n;
    bit seen_seq[int unsigned];
    bit used[int unsigned];
    matched = st[95:64];
    n = (matched < nent) ? matched : nent;
    first_seq = (wrap && matched > nent) ? matched - nent : 0;
    for (int unsigned e = 0; e < nent; e++) begin
      bit [127:0] raw;
      bit [127:0] d;
      ita_mdl_capture::meta_t m;
      byte unsigned b[128];
      int unsigned chunks;
      int found;
      env.regs.ta_read(ita_pkg::TBL_OBS_CAP_META, e, raw);
      m = ita_mdl_capture::meta_decode(raw);
      if (e >= n) begin
        if (raw != '0) fail($sformatf("%s: entry %0d not written reads %h", what, e, raw));
        continue;
      end
      if (!m.valid) begin
        fail($sformatf("%s: entry %0d not VALID", what, e));
        continue;
      end
      // SEQ: one-shot entry e = SEQ e; wrap: SEQ = e modulo the entries, among the newest
      if (wrap) begin
        if (m.seq % nent != e || m.seq < first_seq % 65536 || seen_seq.exists(m.seq))
          fail($sformatf("%s: entry %0d holds SEQ %0d (matched %0d)", what, e, m.seq, matched));
      end else if (m.seq != e) fail($sformatf("%s: entry %0d holds SEQ %0d", what, e, m.seq));
      seen_seq[m.seq] = 1'b1;
      chunks = (m.cap_len + 15) / 16;
      if (edge_cfg && e % 4 != 0 && chunks > 3) chunks = 3;
      foreach (b[i]) b[i] = 8'd0;
      for (int unsigned c = 0; c < chunks; c++) begin
        env.regs.ta_read(ita_pkg::TBL_OBS_CAP_BYTES, e * 8 + c, d);
        for (int unsigned i = 0; i < 16; i++) b[16*c+i] = d[8*i+:8];
      end
      // The frame of the round with these bytes, not yet taken
      found = -1;
      foreach (xs[k]) begin
        bit same;
        int unsigned nb;
        if (used.exists(k)) continue;
        nb = (16 * chunks < m.cap_len) ? 16 * chunks : m.cap_len;
        if (xs[k].rx_len < nb) continue;
        same = 1'b1;
        for (int unsigned i = 0; i < nb; i++)
        if (b[i] != xs[k].frm.data[i]) begin
          same = 1'b0;
          break;
        end
        if (same) begin
          found = k;
          break;
        end
      end
      if (found < 0) begin
        fail($sformatf(
             "%s: entry %0d (SEQ %0d) holds the bytes of no frame of the round", what, e, m.seq));
        continue;
      end
      used[found] = 1'b1;
      begin
        ita_mdl_capture::meta_t em;
        byte unsigned eb[128];
        string diff;
        cap.record(xs[found], 4'b0001, em, eb);
        if (changed) begin
          if (m.words == 4'b0010 && xs[found].desc.action == ita_pkg::ACT_GROUP) em.words = 4'b0010;
        end
        diff = ita_mdl_capture::meta_diff(m, em);
        if (diff != "") fail($sformatf("%s: entry %0d (SEQ %0d): %s", what, e, m.seq, diff));
        for (int unsigned i = 0; i < 16 * chunks; i++)
        if (b[i] != eb[i]) begin
          fail($sformatf("%s: entry %0d byte %0d: %02h, the frame's %02h", what, e, i, b[i], eb[i]
               ));
          break;
        end
      end
      entries_checked++;
    end
    if (seen_seq.size() != n)
      fail($sformatf("%s: %0d distinct SEQ values in %0d entries", what, seen_seq.size(), n));
  endtask

  local task round(string what, bit wrap, bit change);
    ita_mdl_expect xs[$];
    bit [127:0] st;
    int unsigned nfr;
    int unsigned ngroup;
    int unsigned matched;
    int unsigned written;
    int unsigned full;
    int unsigned noslot;
    cap.trig[0] = '{default: '0};
    cap.word_en = 4'b0001;
    write_word(0);
    cap_ctrl(1'b1, wrap, 4'b0001, 1'b1);
    traffic(xs, change);
    nfr = xs.size();
    ngroup = 0;
    foreach (xs[i]) if (xs[i].parsed && xs[i].desc.action == ita_pkg::ACT_GROUP) ngroup++;
    env.regs.ta_read(ita_pkg::TBL_OBS_CAP_CFG, 1, st);
    matched = st[95:64];
    written = st[63:32];
    full    = st[111:96];
    noslot  = st[127:112];
    $display("%s: %s: %0d frames (%0d to the group), MATCHED %0d WRITTEN %0d %s %0d %s", name,
             what, nfr, ngroup, matched, written, "NOREC_FULL", full,
             $sformatf("NOREC_SLOT %0d WPTR %0d%s%s; frames parsed and not joined: at most %0d",
                       noslot, st[15:0], st[16] ? " WRAPPED" : "", st[17] ? " STOPPED" : "",
                       in_flight_max));
    if (noslot != 0) fail($sformatf("%s: NOREC_SLOT %0d", what, noslot));
    if (!st[18]) fail($sformatf("%s: TRIGGERED 0", what));
    if (!change) begin
      if (matched != nfr) fail($sformatf("%s: MATCHED %0d, %0d frames sent", what, matched, nfr));
    end else if (matched < ngroup || matched > nfr)
      fail($sformatf("%s: MATCHED %0d outside %0d to %0d", what, matched, ngroup, nfr));
    if (wrap) begin
      if (written != matched || full != 0 || st[16] != (matched > nent) || st[17])
        fail($sformatf("%s: wrap mode status", what));
    end else begin
      if (written != ((matched < nent) ? matched : nent) || written + full != matched ||
          st[17] != (matched >= nent))
        fail($sformatf("%s: one-shot status", what));
    end
    check_entries(what, xs, st, wrap, change);
  endtask

  virtual task body();
    bit [127:0] d;
    reset_all(40, 20);
    init();
    env.regs.ta_read(ita_pkg::TBL_OBS_CAP_CFG, 2, d);
    nent   = d[15:0];
    nwords = d[19:16];
    if (nent != env.cfg.cfg.CAPTURE || d[31:24] != ita_pkg::DESC_CREDITS)
      fail($sformatf("CAPS: %0d entries, %0d spare slots", nent, d[31:24]));
    cap = new(env.cfg, nwords);
    bs = new();
    bs.floods = 1'b0;
    bs.apply(env);
    g_mc = env.cfg.cfg.NGROUPS - 1;
    begin
      ita_mdl_tables::group_t g;
      ita_mdl_tables::rep_t   e;
      int unsigned            glen;
      glen = edge_cfg ? 64 : env.cfg.cfg.REP_ENTRIES;
      for (int unsigned a = 0; a < glen; a++) begin
        e = '{
            port: a % env.cfg.nports,
            untagged: 1'b1,
            vid: ita_bridge_setup::VID_UNTAGGED,
            routed: 0,
            nhop: 0
        };
        env.mdl.tbl.rep[a] = e;
        env.regs.set_rep(a, e);
      end
      g = '{base: 0, len: glen, excl_src: 1'b0};
      env.mdl.tbl.group[g_mc] = g;
      env.regs.set_group(g_mc, g);
    end
    bs.entry(env, ita_bridge_setup::VID_UNTAGGED, MAC_MC, ita_pkg::EMD_GROUP, g_mc);
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      env.mon[p].ready_pct = 100;
      env.mon[p].pause_en  = 1'b0;
    end
    env.mdl.lossy = 1'b1;
    fork
      watch_join();
    join_none
    round("round 1, wrap", 1'b1, 1'b0);
    round("round 2, one-shot", 1'b0, 1'b0);
    round("round 3, trigger changed in flight", 1'b1, 1'b1);
    $display("%s: %0d entries checked; frames parsed and not joined: at most %0d", name,
             entries_checked, in_flight_max);
    if (in_flight_max <= 8)
      fail($sformatf(
           "at most %0d frames waited for their join: the case is not reached", in_flight_max));
    check_no_leak();
    env.sb.finish();
    check_counters(1'b0);
  endtask
endclass : ita_test_cap_join
