// ita_test_capture: the capture buffer (chapter "Observability unit", section "Capture buffer")
// against the model (ita_mdl_capture) under random traffic.
//
// First the accesses the chapter answers with err (writes of the record tables, entries and trigger
// words out of range, a write of STATUS). Setup: the bridging setup with flood groups and random
// traffic classes, the routing setup; the odd MAC ports take frames up to a smaller maximum (1,518
// bytes on the Edge-switch, 300 on Lab-min), so that oversize frames are truncated there. Traffic:
// random bridged frames (ita_seq_unicast: tuser errors, runts, oversize frames, every destination
// of its mix, no header faults and no stacks past the parser's limits, whose parse-side fields the
// parser chapter does not fix), routed frames (ita_seq_routed) and CPU injects, with random gaps.
// Rounds (+rounds, default 16), one-shot and wrap in turn: word 0 with a zero mask (every frame
// matches) in rounds 0 and 1, else with one condition, the next of the list in each round: source
// port, action with destination port, action group (with the flood group), drop reason at the join,
// trap reason, VID, IP protocol, L4 destination port bits, IPv6 present, a tag present, MAC
// destination, MAC source, IPv4 source bits, IPv6 destination bits (parse-side conditions always
// with the presence bit of their header); the other words one or two random conditions, each
// enabled at random; CLEAR, frames, drain. Checks per round: MATCHED within the model's count
// (frames whose outcome the parse leaves open counted as may-match, none in this traffic by
// construction), TRIGGERED, STOPPED / WRAPPED, WRITTEN, WPTR, NOREC_FULL, NOREC_SLOT 0, ARMED,
// WRITTEN + NOREC_FULL + NOREC_SLOT = MATCHED; every entry read by table access: the entries the
// mode keeps are VALID and each holds the metadata and the first bytes of a distinct matching frame
// (bytes equal, bytes past CAP_LEN zero, metadata equal to the model's; SEQ the entry's number:
// entry e holds SEQ e in one-shot mode, SEQ = e modulo the entries and among the newest in wrap
// mode; TS not decreasing with SEQ), the other entries read all zero; per source (MAC port or the
// CPU port, whose frames keep their order) the recorded frames are the oldest matching ones
// (one-shot) or the newest (wrap), in SEQ order; IRQ_OBS_CAPTURE set exactly when a frame matched,
// and, after it is cleared, not set again by further matching frames in wrap mode. Freeze round:
// FREEZE set and a trigger on one destination MAC; traffic drained, then the trigger frame (a frame
// with a tuser error, dropped at the join) alone on the idle switch, then more traffic: the
// snapshot (TBL_OBS_CTRL COUNT advanced by one) equals the model's counts before the trigger frame
// plus its receive and drop counts, while the live counters equal the model's counts after all
// traffic (strict). The run fails unless every condition was in a word that matched a frame, a
// one-shot round stopped and a wrap round overwrote entries. On the Edge-switch the entries not
// written are read in part (the first four past the written ones and the last), the bytes of a
// written entry are read in full for every fourth entry and the first 32 bytes for the others, and
// the rounds after the first two carry half the frames. Not checked: the interrupt pulse of STOPPED
// apart from the first match's (both are seen as one sticky bit), NOREC_SLOT under line-rate
// traffic (this traffic has gaps; the bound is the chapter's).
// Plusargs: +rounds=N (default 16), +frames=N per round (default: Lab-min 150, Edge-switch 300).
class ita_test_capture extends ita_test_base;
  typedef enum int unsigned {
    C_SRC     = 0,
    C_DST     = 1,
    C_GROUP   = 2,
    C_DROP    = 3,
    C_TRAP    = 4,
    C_VID     = 5,
    C_PROTO   = 6,
    C_L4      = 7,
    C_V6      = 8,
    C_TAG     = 9,
    C_MAC_DA  = 10,
    C_MAC_SA  = 11,
    C_IP4_SRC = 12,
    C_IP6_DST = 13
  } cond_e;
  localparam int unsigned NUM_CONDS = 14;
  localparam int unsigned IRQ_CAPTURE_BIT = 12;
  localparam bit [47:0] MAC_FRZ = 48'h02_f2_00_00_00_01;

  int unsigned rounds;
  int unsigned frames;
  int unsigned nent;  // entries (CFG.CAPTURE)
  int unsigned nwords;  // trigger words
  ita_bridge_setup bs;
  ita_route_setup rs;
  ita_seq_unicast su;
  ita_seq_routed sr;
  ita_mdl_capture cap;
  longint unsigned cond_hits[int unsigned];  // conditions of words that matched a frame
  longint unsigned entries_checked;
  bit seen_stopped;  // a one-shot round stopped with every entry written
  bit seen_wrapped;  // a wrap round overwrote entries

  function new(ita_cfg_pkg::cfg_t cfg);
    super.new("capture", cfg);
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 2 + NUM_CONDS;
    if (!$value$plusargs("frames=%d", frames)) frames = (cfg.CORE_W == 512) ? 300 : 150;
    entries_checked = 0;
    seen_stopped = 1'b0;
    seen_wrapped = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Trigger words
  // ---------------------------------------------------------------------------------------
  local function void small_set(ref ita_mdl_capture::word_t w, input int unsigned lsb,
                                input int unsigned width, input bit [127:0] v, input bit [127:0] m);
    for (int unsigned i = 0; i < width; i++) begin
      w.small_v[lsb+i] = v[i];
      w.small_m[lsb+i] = m[i];
    end
  endfunction

  local function void need_present(ref ita_mdl_capture::word_t w, input int unsigned b);
    w.small_v[ita_mdl_capture::SF_PRESENT+b] = 1'b1;
    w.small_m[ita_mdl_capture::SF_PRESENT+b] = 1'b1;
  endfunction

  // One condition into word w; broad (word 0 of a round, which must match some frame) takes
  // the values that the traffic makes common: any group, DROP_UNKNOWN_VLAN, TRAP_EM_ENTRY, one
  // address or port bit instead of two.
  local function void add_cond(ref ita_mdl_capture::word_t w, input cond_e c, input bit broad);
    case (c)
      C_SRC: small_set(w, ita_mdl_capture::SF_SRC_PORT, 4, $urandom_range(env.cfg.nports - 1), '1);
      C_DST: begin
        small_set(w, ita_mdl_capture::SF_ACTION, 2, ita_pkg::ACT_FORWARD, '1);
        small_set(w, ita_mdl_capture::SF_DST_PORT, 4, $urandom_range(env.cfg.cpu_port), '1);
      end
      C_GROUP: begin
        small_set(w, ita_mdl_capture::SF_ACTION, 2, ita_pkg::ACT_GROUP, '1);
        if (!broad && $urandom_range(1)) small_set(w, ita_mdl_capture::SF_GROUP, 10, 0, '1);
      end
      C_DROP: begin
        ita_pkg::drop_reason_e r[$];
        r = '{
            ita_pkg::DROP_MAC_ERROR,
            ita_pkg::DROP_OVERSIZE,
            ita_pkg::DROP_UNKNOWN_VLAN,
            ita_pkg::DROP_VLAN_FILTER,
            ita_pkg::DROP_SAME_PORT,
            ita_pkg::DROP_DISCARD_ENTRY,
            ita_pkg::DROP_SRC_DISCARD,
            ita_pkg::DROP_NO_ROUTE,
            ita_pkg::DROP_TTL_EXPIRED,
            ita_pkg::DROP_NEXT_HOP,
            ita_pkg::DROP_NONE
        };
        if (broad) r = '{ita_pkg::DROP_UNKNOWN_VLAN};
        small_set(w, ita_mdl_capture::SF_DROP, 6, r[$urandom_range(r.size()-1)], '1);
      end
      C_TRAP: begin
        ita_pkg::trap_reason_e r[$];
        r = '{
            ita_pkg::TRAP_RESERVED_MC,
            ita_pkg::TRAP_EM_ENTRY,
            ita_pkg::TRAP_ROUTER_MAC,
            ita_pkg::TRAP_ROUTE
        };
        if (broad) r = '{ita_pkg::TRAP_EM_ENTRY};
        small_set(w, ita_mdl_capture::SF_TRAP, 4, r[$urandom_range(r.size()-1)], '1);
      end
      C_VID:
      small_set(w, ita_mdl_capture::SF_VID, 12, $urandom_range(1
                ) ? ita_bridge_setup::VID_TAGGED : ita_bridge_setup::VID_ROUTED, '1);
      C_PROTO: begin
        need_present(w, ita_pkg::HDR_IPV4);
        small_set(w, ita_mdl_capture::SF_IP_PROTO, 8, $urandom_range(1) ? 17 : 6, '1);
      end
      C_L4: begin
        need_present(w, ita_pkg::HDR_UDP);
        small_set(w, ita_mdl_capture::SF_L4_DPORT, 16, $urandom_range(3), broad ? 'h1 : 'h3);
      end
      C_V6: need_present(w, ita_pkg::HDR_IPV6);
      C_TAG: need_present(w, ita_pkg::HDR_VLAN0);
      C_MAC_DA: begin
        w.mac_v[47:0] =
            ita_bridge_setup::host_mac($urandom_range(env.cfg.nports - 1), $urandom_range(1));
        w.mac_m[47:0] = '1;
      end
      C_MAC_SA: begin
        w.mac_v[95:48] =
            ita_bridge_setup::host_mac($urandom_range(env.cfg.nports - 1), $urandom_range(1));
        w.mac_m[95:48] = '1;
      end
      C_IP4_SRC: begin
        need_present(w, ita_pkg::HDR_IPV4);
        w.ips_v = 128'($urandom_range(3)) << 30;
        w.ips_m = (broad ? 128'h2 : 128'h3) << 30;
      end
      default: begin
        need_present(w, ita_pkg::HDR_IPV6);
        w.ipd_v = 128'($urandom_range(3)) << 126;
        w.ipd_m = (broad ? 128'h2 : 128'h3) << 126;
      end
    endcase
  endfunction

  local task write_word(int unsigned w);
    ita_mdl_capture::word_t t;
    bit [127:0] parts[8];
    t = cap.trig[w];
    parts = '{t.small_v, t.small_m, t.mac_v, t.mac_m, t.ips_v, t.ips_m, t.ipd_v, t.ipd_m};
    for (int unsigned p = 0; p < 8; p++)
      env.regs.ta_write(ita_pkg::TBL_OBS_CAP_CFG, 16 + 8 * w + p, parts[p]);
  endtask

  local task cap_ctrl(bit en, bit wrap, bit freeze, bit [3:0] wen, bit clear);
    bit [127:0] d;
    d = '0;
    d[0] = en;
    d[1] = wrap;
    d[2] = freeze;
    d[7:4] = wen;
    d[8] = clear;
    env.regs.ta_write(ita_pkg::TBL_OBS_CAP_CFG, 0, d);
  endtask

  // The words of a round: word 0 matches every frame (mask zero) in rounds 0 and 1, else it
  // holds the single condition (round - 2) modulo the conditions; the other words one or two
  // random conditions, each enabled at random. conds[w] lists the conditions of word w.
  local task random_trigger(int unsigned round, ref int unsigned conds[4][$]);
    cap.word_en = 4'b0001;
    for (int unsigned w = 0; w < nwords; w++) begin
      int unsigned n;
      conds[w].delete();
      cap.trig[w] = '{default: '0};
      if (w == 0) begin
        if (round >= 2) begin
          conds[w].push_back((round - 2) % NUM_CONDS);
          add_cond(cap.trig[w], cond_e'((round - 2) % NUM_CONDS), 1'b1);
        end
      end else begin
        n = 1 + $urandom_range(1);
        for (int unsigned i = 0; i < n; i++) begin
          cond_e c;
          c = cond_e'($urandom_range(NUM_CONDS - 1));
          conds[w].push_back(c);
          add_cond(cap.trig[w], c, 1'b0);
        end
        cap.word_en[w] = ($urandom_range(1) == 1);
      end
      write_word(w);
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------------------
  local task set_ports();
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      int unsigned ml;
      ml = (p % 2 == 1) ? (edge_cfg ? 1518 : 300) : env.cfg.max_frame;
      env.regs.set_port(p, 1'b1, 1'b1, ml);
      env.mdl.tbl.max_len[p] = ml;
    end
    repeat (200) @(posedge env.crif.core_clk);
  endtask

  local task traffic(int unsigned n, ref ita_mdl_expect xs[$]);
    for (int unsigned i = 0; i < n; i++) begin
      int unsigned k;
      ita_frame f;
      k = $urandom_range(99);
      if (k < 4) f = su.gen_inject();
      else if (k < 30) f = sr.gen_frame($urandom_range(env.cfg.nports - 1));
      else f = su.gen_frame($urandom_range(env.cfg.nports - 1));
      xs.push_back(env.send(f));
    end
  endtask

  local task drain(string what);
    bit ok;
    env.drain(20000, 64'd3_000_000, ok);
    if (!ok) fail($sformatf("%s: traffic did not drain", what));
  endtask

  // ---------------------------------------------------------------------------------------
  // Reading back
  // ---------------------------------------------------------------------------------------
  local task read_status(output bit [127:0] st);
    env.regs.ta_read(ita_pkg::TBL_OBS_CAP_CFG, 1, st);
  endtask

  // Metadata and the bytes of entry e (n bytes; the chunk holding byte n is read whole).
  // Metadata and the bytes of entry e: the chunks up to the one holding byte CAP_LEN - 1, at
  // most max_chunks of them; nb is the number of bytes read.
  local task read_entry(int unsigned e, input int unsigned max_chunks,
                        output ita_mdl_capture::meta_t m, output bit [127:0] raw,
                        output byte unsigned b[128], output int unsigned nb);
    bit [127:0] d;
    int unsigned chunks;
    env.regs.ta_read(ita_pkg::TBL_OBS_CAP_META, e, raw);
    m = ita_mdl_capture::meta_decode(raw);
    foreach (b[i]) b[i] = 8'd0;
    chunks = m.valid ? (int'(m.cap_len) + 15) / 16 : 1;
    if (chunks == 0) chunks = 1;
    if (chunks > max_chunks) chunks = max_chunks;
    for (int unsigned c = 0; c < chunks; c++) begin
      env.regs.ta_read(ita_pkg::TBL_OBS_CAP_BYTES, e * 8 + c, d);
      for (int unsigned i = 0; i < 16; i++) b[16*c+i] = d[8*i+:8];
    end
    nb = 16 * chunks;
  endtask

  // ---------------------------------------------------------------------------------------
  // One round
  // ---------------------------------------------------------------------------------------
  local task round(int unsigned r, bit wrap);
    int unsigned conds[4][$];
    ita_mdl_expect xs[$];
    bit [3:0] hit[$];
    bit [3:0] open[$];
    int unsigned lo;
    int unsigned hi;
    bit [127:0] st;
    bit [31:0] irq;
    longint unsigned matched;
    int unsigned nvalid;
    int unsigned rec_of_frame[int unsigned];  // frame index -> SEQ of its entry
    int unsigned used[int unsigned];  // frame index recorded
    bit [31:0] ts_by_seq[longint unsigned];  // TS of the valid entries by SEQ
    string what;
    what = $sformatf("round %0d (%s)", r, wrap ? "wrap" : "one-shot");
    random_trigger(r, conds);
    cap_ctrl(1'b1, wrap, 1'b0, cap.word_en, 1'b1);
    env.regs.write_reg(ita_regs_pkg::REG_IRQ_STATUS, 32'd1 << IRQ_CAPTURE_BIT);
    // Edge-switch: the rounds after the first two with half the frames
    traffic((edge_cfg && r >= 2) ? frames / 2 : frames, xs);
    drain(what);
    env.sb.finish();
    // Model: which frames match
    lo = 0;
    hi = 0;
    foreach (xs[i]) begin
      bit [3:0] h;
      bit [3:0] o;
      cap.match(xs[i], h, o);
      hit.push_back(h);
      open.push_back(o);
      if (h != 0) lo++;
      if (h != 0 || o != 0) hi++;
      for (int unsigned w = 0; w < nwords; w++)
      if (h[w]) foreach (conds[w][j]) cond_hits[conds[w][j]]++;
    end
    read_status(st);
    env.regs.read_reg(ita_regs_pkg::REG_IRQ_STATUS, irq);
    matched = st[95:64];
    $display("%s: %s: words %01h, model %0d matching (%0d open), MATCHED %0d WRITTEN %0d %s", name,
             what, cap.word_en, lo, hi - lo, matched, st[63:32],
             $sformatf("WPTR %0d NOREC_FULL %0d NOREC_SLOT %0d%s%s%s%s", st[15:0], st[111:96],
                       st[127:112], st[16] ? " WRAPPED" : "", st[17] ? " STOPPED" : "",
                       st[18] ? " TRIGGERED" : "", st[19] ? " ARMED" : ""));
    if (matched < lo || matched > hi)
      fail($sformatf("%s: MATCHED %0d, model %0d to %0d", what, matched, lo, hi));
    if (st[18] != (matched != 0)) fail($sformatf("%s: TRIGGERED %0d", what, st[18]));
    if (st[127:112] != 0) fail($sformatf("%s: NOREC_SLOT %0d", what, st[127:112]));
    if (st[63:32] + st[111:96] + st[127:112] != matched)
      fail($sformatf(
           "%s: WRITTEN %0d + NOREC_FULL %0d + NOREC_SLOT %0d is not MATCHED %0d",
           what,
           st[63:32],
           st[111:96],
           st[127:112],
           matched
           ));
    if (irq[IRQ_CAPTURE_BIT] != (matched != 0))
      fail($sformatf(
           "%s: IRQ_OBS_CAPTURE %0d with %0d frames matched", what, irq[IRQ_CAPTURE_BIT], matched));
    nvalid = (matched < nent) ? matched : nent;
    if (!wrap && st[17]) seen_stopped = 1'b1;
    if (wrap && matched > nent) seen_wrapped = 1'b1;
    if (!wrap) begin
      if (st[63:32] != nvalid || st[17] != (matched >= nent) || st[111:96] != matched - nvalid ||
          st[15:0] != nvalid % nent || st[16] || st[19] != (matched < nent))
        fail($sformatf(
             "%s: one-shot status WRITTEN %0d STOPPED %0d NOREC_FULL %0d WPTR %0d %s",
             what,
             st[63:32],
             st[17],
             st[111:96],
             st[15:0],
             "not as MATCHED gives"
             ));
    end else begin
      if (st[63:32] != matched || st[16] != (matched >= nent) || st[17] ||
          st[15:0] != matched % nent || st[111:96] != 0 || !st[19])
        fail($sformatf(
             "%s: wrap status WRITTEN %0d WRAPPED %0d WPTR %0d %s",
             what,
             st[63:32],
             st[16],
             st[15:0],
             "not as MATCHED gives"
             ));
    end
    // Entries
    for (int unsigned e = 0; e < nent; e++) begin
      ita_mdl_capture::meta_t m;
      bit [127:0] raw;
      byte unsigned b[128];
      bit want_valid;
      int unsigned nb;
      longint unsigned seq_exp;
      int found;
      want_valid = e < nvalid;
      // Entries not written: all of them with up to 32 entries, else the first four past the
      // written ones and the last (each read is a table access of its own)
      if (!want_valid && nent > 32 && e >= nvalid + 4 && e != nent - 1) continue;
      // Edge-switch: every entry's first 32 bytes, all bytes of every fourth entry
      read_entry(e, (!edge_cfg || e % 4 == 0) ? 8 : 2, m, raw, b, nb);
      if (want_valid && m.valid) ts_by_seq[m.seq] = m.ts;
      if (!want_valid) begin
        bit z;
        z = (raw == '0);
        foreach (b[i]) if (b[i] != 0) z = 1'b0;
        if (!z) fail($sformatf("%s: entry %0d not written reads %032h", what, e, raw));
        continue;
      end
      entries_checked++;
      if (!m.valid) begin
        fail($sformatf("%s: entry %0d reads VALID 0", what, e));
        continue;
      end
      // SEQ: one-shot entry e holds SEQ e; wrap: the newest nent, e = SEQ mod nent
      if (!wrap) seq_exp = e;
      else begin
        longint unsigned base;
        base = (matched > nent) ? matched - nent : 0;
        seq_exp = base + ((e + nent - (base % nent)) % nent);
      end
      if (m.seq != 16'(seq_exp))
        fail($sformatf("%s: entry %0d SEQ %0d, expected %0d", what, e, m.seq, 16'(seq_exp)));
      // The frame: a matching frame with the same source, length and bytes
      found = -1;
      foreach (xs[i]) begin
        bit same;
        if (used.exists(i) || (hit[i] == 0 && open[i] == 0)) continue;
        if (xs[i].desc.src_port != m.src_port || xs[i].desc.len != m.len) continue;
        same = 1'b1;
        for (int unsigned j = 0; j < nb && same; j++)
        if (b[j] != ((j < xs[i].rx_len) ? xs[i].frm.data[j] : 8'd0)) same = 1'b0;
        if (same) begin
          found = i;
          break;
        end
      end
      if (found < 0) begin
        fail($sformatf(
             "%s: entry %0d (SEQ %0d, src %0d, len %0d): no matching frame %s",
             what,
             e,
             m.seq,
             m.src_port,
             m.len,
             "of the round has these bytes"
             ));
        continue;
      end
      used[found] = 1;
      rec_of_frame[found] = int'(seq_exp);
      begin
        ita_mdl_capture::meta_t xm;
        byte unsigned xb[128];
        string d;
        cap.record(xs[found], hit[found], xm, xb);
        // The words that matched: those the model decides, and any it leaves open
        if ((m.words & hit[found]) == hit[found] && (m.words & ~(hit[found] | open[found])) == 0)
          xm.words = m.words;
        d = ita_mdl_capture::meta_diff(m, xm);
        if (d != "") fail($sformatf("%s: entry %0d (%s): %s", what, e, xs[found].frm.brief(), d));
      end
    end
    // Order: per source, the oldest (one-shot) or the newest (wrap) matching frames, in SEQ
    // order; TS not decreasing with SEQ
    begin
      int unsigned by_src[int unsigned][$];
      foreach (xs[i]) if (hit[i] != 0 || open[i] != 0) by_src[xs[i].frm.src_port].push_back(i);
      foreach (by_src[s]) begin
        bit seen_rec;
        bit seen_gap;
        int last_seq;
        seen_rec = 1'b0;
        seen_gap = 1'b0;
        last_seq = -1;
        foreach (by_src[s][j]) begin
          int unsigned i;
          i = by_src[s][j];
          if (rec_of_frame.exists(i)) begin
            if (!wrap && seen_gap)
              fail($sformatf(
                   "%s: source %0d: %s recorded after an older matching frame %s",
                   what,
                   s,
                   xs[i].frm.brief(),
                   "was not"
                   ));
            if (int'(rec_of_frame[i]) <= last_seq)
              fail($sformatf(
                   "%s: source %0d: %s has SEQ %0d, not after %0d",
                   what,
                   s,
                   xs[i].frm.brief(),
                   rec_of_frame[i],
                   last_seq
                   ));
            last_seq = rec_of_frame[i];
            seen_rec = 1'b1;
          end else if (hit[i] != 0) begin
            if (wrap && seen_rec)
              fail($sformatf(
                   "%s: source %0d: %s not recorded, an older matching frame was",
                   what,
                   s,
                   xs[i].frm.brief()
                   ));
            seen_gap = 1'b1;
          end
        end
      end
    end
    begin
      longint unsigned prev;
      bit have;
      have = 1'b0;
      foreach (ts_by_seq[q]) begin
        bit back;
        back = ts_by_seq[q] < ts_by_seq[prev] && (ts_by_seq[prev] - ts_by_seq[q]) < 32'h8000_0000;
        if (have && back)
          fail($sformatf(
               "%s: SEQ %0d has TS %0d, before SEQ %0d's %0d",
               what,
               q,
               ts_by_seq[q],
               prev,
               ts_by_seq[prev]
               ));
        prev = q;
        have = 1'b1;
      end
    end
    // Wrap: no further interrupt once triggered
    if (wrap && matched != 0) begin
      ita_mdl_expect more[$];
      env.regs.write_reg(ita_regs_pkg::REG_IRQ_STATUS, 32'd1 << IRQ_CAPTURE_BIT);
      traffic(frames / 4, more);
      drain(what);
      env.regs.read_reg(ita_regs_pkg::REG_IRQ_STATUS, irq);
      if (irq[IRQ_CAPTURE_BIT]) fail($sformatf("%s: IRQ_OBS_CAPTURE again without a CLEAR", what));
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Freeze
  // ---------------------------------------------------------------------------------------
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
      if (d.rx[p] != m.rx[p])
        $display(
            "  rx port %0d: %0d/%0d, model %0d/%0d",
            p,
            d.rx[p].pkts,
            d.rx[p].bytes,
            m.rx[p].pkts,
            m.rx[p].bytes
        );
      foreach (m.drop[r])
      if (d.drop[r] != m.drop[r])
        $display(
            "  drop reason %0d: %0d/%0d, model %0d/%0d",
            r,
            d.drop[r].pkts,
            d.drop[r].bytes,
            m.drop[r].pkts,
            m.drop[r].bytes
        );
    end
    return bad;
  endfunction

  local task freeze_round();
    ita_mdl_expect xs[$];
    ita_mdl_expect tx;
    ita_mdl_counters snap_mdl;
    ita_mdl_counters snap_dut;
    ita_frame f;
    bit [127:0] c0;
    bit [127:0] c1;
    bit [127:0] st;
    bit [31:0] irq;
    cap.word_en = 4'b0001;
    cap.trig[0] = '{default: '0};
    cap.trig[0].mac_v[47:0] = MAC_FRZ;
    cap.trig[0].mac_m[47:0] = '1;
    write_word(0);
    cap_ctrl(1'b1, 1'b0, 1'b1, 4'b0001, 1'b1);
    env.regs.write_reg(ita_regs_pkg::REG_IRQ_STATUS, 32'd1 << IRQ_CAPTURE_BIT);
    traffic(frames / 2, xs);
    drain("freeze: before the trigger");
    env.sb.finish();
    env.regs.ta_read(ita_pkg::table_id_e'(env.regs.TBL_OBS_CTRL), 0, c0);
    // The trigger frame: to MAC_FRZ (unknown: a flood), with a tuser error, alone
    f = ita_seq_fixed::udp_frame(env.new_id(), 0, 1, 100);
    for (int unsigned i = 0; i < 6; i++) f.data[i] = MAC_FRZ[47-8*i-:8];
    f.mac_err = 1'b1;
    tx = env.send(f);
    snap_mdl = new(env.cfg);
    snap_mdl.copy_from(env.mdl.cnt);
    snap_mdl.add_rx(0, tx.rx_len);
    if (ita_mdl_capture::join_drop(tx) != ita_pkg::DROP_NONE)
      snap_mdl.add_drop(ita_mdl_capture::join_drop(tx), tx.rx_len);
    else fail("freeze: the trigger frame is not dropped at the join by the model");
    drain("freeze: the trigger frame");
    env.regs.ta_read(ita_pkg::table_id_e'(env.regs.TBL_OBS_CTRL), 0, c1);
    if (c1[15:8] != 8'(c0[15:8] + 1))
      fail($sformatf("freeze: snapshot count %0d before the trigger, %0d after", c0[15:8], c1[15:8]
           ));
    // The live counters go on
    traffic(frames / 2, xs);
    drain("freeze: after the trigger");
    env.sb.finish();
    read_status(st);
    env.regs.read_reg(ita_regs_pkg::REG_IRQ_STATUS, irq);
    if (st[95:64] != 1 || !st[18] || !irq[IRQ_CAPTURE_BIT])
      fail($sformatf(
           "freeze: MATCHED %0d TRIGGERED %0d IRQ_OBS_CAPTURE %0d, expected 1, 1, 1",
           st[95:64],
           st[18],
           irq[IRQ_CAPTURE_BIT]
           ));
    snap_dut = new(env.cfg);
    env.read_counters(snap_dut, 1'b1);
    if (same("snapshot at the trigger frame", snap_dut, snap_mdl) != 0)
      fail("freeze: the snapshot differs from the model's counts at the trigger frame");
    check_counters(1'b1);
    if (same("live counters after the freeze round", dut_cnt, env.mdl.cnt) != 0)
      fail("freeze: live counters differ from the model's counts");
  endtask

  virtual task body();
    bit [127:0] caps;
    reset_all(40, 20);
    init();
    nent   = env.cfg.cfg.CAPTURE;
    // The chapter's trigger words: Edge-switch 4, Lab-min 2
    nwords = edge_cfg ? 4 : 2;
    env.regs.ta_read(ita_pkg::TBL_OBS_CAP_CFG, 2, caps);
    if (caps[15:0] != nent || caps[19:16] != nwords)
      fail($sformatf(
           "CAPS: %0d entries, %0d trigger words; the chapter gives %0d and %0d",
           caps[15:0],
           caps[19:16],
           nent,
           nwords
           ));
    cap = new(env.cfg, nwords);
    // Accesses the chapter answers with err: a write of a record table, an entry at or above
    // the entries, a configuration entry outside the table or a trigger word at or above the
    // trigger words, a write of STATUS
    begin
      bit [127:0] d;
      bit err;
      env.regs.ta_access(ita_pkg::TBL_OBS_CAP_META, 0, 1'b1, 1'b0, '0, d, err, 1'b1);
      env.regs.ta_access(ita_pkg::TBL_OBS_CAP_BYTES, 0, 1'b1, 1'b0, '0, d, err, 1'b1);
      env.regs.ta_access(ita_pkg::TBL_OBS_CAP_META, nent, 1'b0, 1'b0, '0, d, err, 1'b1);
      env.regs.ta_access(ita_pkg::TBL_OBS_CAP_BYTES, nent * 8, 1'b0, 1'b0, '0, d, err, 1'b1);
      env.regs.ta_access(ita_pkg::TBL_OBS_CAP_CFG, 3, 1'b0, 1'b0, '0, d, err, 1'b1);
      env.regs.ta_access(ita_pkg::TBL_OBS_CAP_CFG, 1, 1'b1, 1'b0, '0, d, err, 1'b1);
      if (nwords < 4)
        env.regs.ta_access(ita_pkg::TBL_OBS_CAP_CFG, 16 + 8 * nwords, 1'b0, 1'b0, '0, d, err, 1'b1);
    end
    bs = new();
    bs.floods = 1'b1;
    bs.grp_ports = 9'h005;
    bs.mirror_port = env.cfg.nports - 1;
    bs.mir_port = 1;
    bs.apply(env);
    rs = new();
    rs.apply(env);
    set_ports();
    su = new(env, bs);
    su.herr_pct = 0;
    su.beyond_pct = 0;
    su.len_cap = edge_cfg ? 1500 : 400;
    sr = new(env, rs);
    sr.len_max = edge_cfg ? 1000 : 300;
    random_agents(80);
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      env.mon[p].pause_long_pct = 0;
      env.drv[p].idle_max = edge_cfg ? 24 : 96;
    end
    env.cpu.trap_ready_pct = 100;
    env.mdl.lossy = 1'b0;
    env.read_mc = 1'b1;
    for (int unsigned r = 0; r < rounds; r++) round(r, r % 2 == 1);
    freeze_round();
    for (int unsigned c = 0; c < NUM_CONDS; c++) begin
      cond_e ce;
      ce = cond_e'(c);
      $display("%s: condition %s in words that matched: %0d frames", name, ce.name(),
               cond_hits.exists(c) ? cond_hits[c] : 0);
      if (rounds >= 2 + NUM_CONDS && !cond_hits.exists(c))
        fail($sformatf("condition %s never in a word that matched", ce.name()));
    end
    if (rounds >= 2 && !seen_stopped) fail("no one-shot round stopped with every entry written");
    if (rounds >= 2 && !seen_wrapped) fail("no wrap round overwrote entries");
    $display("%s: %0d entries compared", name, entries_checked);
    if (entries_checked == 0) fail("no entry was recorded in any round");
    check_no_leak();
  endtask
endclass : ita_test_capture
