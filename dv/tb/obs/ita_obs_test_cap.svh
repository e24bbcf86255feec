// ita_obs_test_cap: the capture buffer of the observability unit, alone, from the chapter
// "Observability unit" (Capture buffer: where the data comes from, trigger, record, tables,
// modes, counter freeze, interrupt). The test makes synthetic frames and drives, in frame
// order, each frame's parse result (i_res_vld, i_res), its cell words on the capture tap
// (byte 0 of the frame in bits 7:0 of its first word; bytes past the counted length are
// random) and its join (descriptor, counted length, error, truncation and exhaustion
// marks), at most one of each per cycle, the join at least 3 cycles after the parse result
// and after the last word, and never more frames between first word and join than the
// spare slots minus two (so that every matching frame finds a slot). Its own model evaluates
// every joined frame against the trigger words the test wrote (match and mask per field,
// the drop reason by the join's precedence), and gives every record's metadata (SEQ the
// frame's number among the matching frames) and bytes (the first min(length, 128), zero
// past it), STATUS, and the cycles of the interrupt and the snapshot request. Checked:
//   * reset values (CTRL, STATUS zero, CAPS, trigger words, every entry all zero), error
//     answers, every answer in cycle 3, trigger words read back as written (bits outside the
//     fields zero), the CTRL write answer;
//   * one-shot past the last entry: STOPPED, NOREC_FULL, every entry exact, the interrupts of
//     the first match and of the stop; wrap mode past two rounds: WRAPPED, WPTR, each entry
//     the newest record; frames back to back (one join per cycle, one-word frames);
//   * a word with mask zero matches every frame; no word enabled, or EN 0: nothing matches;
//   * FREEZE: the first matching frame after CLEAR takes a counter snapshot in the cycle two
//     after its join, while events run on every class (snapshot reads against the model),
//     later matches take none; a reset in the middle.
//   +rounds=N (one-shot and wrap rounds)
//   * the most frames between first word and join that the bench drives (30, every one
//     matching, every word and parse result before the first join): NOREC_SLOT 0, no gap.
// Not covered: changes of the trigger words while frames are in flight, MATCHED after
// STOPPED (see the bench's test plan).
class ita_obs_test_cap extends ita_obs_test_bank_base;
  localparam logic [7:0] TBL_CFG = 8'h99;
  localparam logic [7:0] TBL_META = 8'h9A;
  localparam logic [7:0] TBL_BYTES = 8'h9B;

  typedef struct {
    int unsigned src_port;
    int unsigned dst_port;
    int unsigned group;
    int unsigned action;
    int unsigned drop_reason;
    int unsigned trap;
    int unsigned vid;
    int unsigned len;
    bit trace;
    logic [15:0] trace_id;
    logic [31:0] ts;
    logic [7:0] ip_proto;
    logic [15:0] sport;
    logic [15:0] dport;
    logic [11:0] present;
    logic [47:0] da;
    logic [47:0] sa;
    logic [127:0] ips;
    logic [127:0] ipd;
    bit err;
    bit trunc;
    bit exh;
    int unsigned clen;  // counted length
    bit noslot;  // its first word finds no free record slot
    byte unsigned b[];  // bytes of the words (clen, then random up to the word's end)
  } cframe_t;

  int unsigned ncap;  // CFG.CAPTURE
  int unsigned nt;  // trigger words
  int unsigned nspare;  // spare slots
  int unsigned cb;  // core bytes
  int unsigned nports;  // MAC ports (the CPU port is nports)

  // Trigger words as written (fields only): parts 0 to 7
  logic [127:0] trig[4][8];
  // Registers of the model
  bit en = 1'b0;
  bit wrap = 1'b0;
  bit freeze = 1'b0;
  logic [3:0] wen = '0;
  int unsigned wptr = 0;
  bit wrapped = 1'b0;
  bit stopped = 1'b0;
  bit triggered = 1'b0;
  longint unsigned written = 0;
  longint unsigned matched = 0;
  int unsigned norec_full = 0;
  int unsigned norec_slot = 0;
  bit matched_known = 1'b1;  // MATCHED while STOPPED is not given by the chapter
  logic [127:0] meta[];  // per entry: the expected metadata
  byte unsigned ebytes[][128];  // per entry: the expected bytes
  longint irq_exp[$];  // cycles of the expected IRQ_OBS_CAPTURE pulses
  longint irq_seen[$];
  longint snap_exp[$];  // snapshot cycles requested by the freeze
  int unsigned n_frames = 0;
  int unsigned n_match = 0;
  int unsigned n_words_match[4];
  int unsigned rounds = 3;

  function new(virtual ita_tb_obs_if vif, int unsigned nports_all, int unsigned nq);
    super.new(vif, nports_all, nq);
    name = "cap";
    void'($value$plusargs("rounds=%d", rounds));
    ncap = vif.capture;
    nt = (ncap >= 64) ? 4 : 2;  // the chapter: Edge-switch 4 words, Lab-min 2
    nspare = 32;  // the chapter: DESC_CREDITS (32) in both configurations
    cb = vif.core_w / 8;
    nports = nports_all - 1;
    meta = new[ncap];
    ebytes = new[ncap];
    foreach (n_words_match[w]) n_words_match[w] = 0;
    for (int w = 0; w < 4; w++) for (int p = 0; p < 8; p++) trig[w][p] = '0;
    clear_model();
  endfunction

  function void clear_model();
    wptr = 0;
    wrapped = 1'b0;
    stopped = 1'b0;
    triggered = 1'b0;
    written = 0;
    matched = 0;
    norec_full = 0;
    norec_slot = 0;
    matched_known = 1'b1;
    foreach (meta[e]) begin
      meta[e] = '0;
      for (int i = 0; i < 128; i++) ebytes[e][i] = 0;
    end
  endfunction

  task automatic irq_mon();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n && vif.irq_capture) irq_seen.push_back(vif.cyc);
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Fields and the trigger
  // ---------------------------------------------------------------------------------------
  function int unsigned drop_of(cframe_t f);
    if (f.err && f.trunc) return 3;  // DROP_OVERSIZE
    if (f.err) return 4;  // DROP_MAC_ERROR
    if (f.action == 2) return f.drop_reason;  // ACT_DROP
    if (f.exh) return 14;  // DROP_BUF_EXHAUSTED
    return 0;
  endfunction

  function logic [127:0] small_of(cframe_t f);
    logic [127:0] v;
    v = '0;
    v[3:0] = 4'(f.src_port);
    v[7:4] = 4'(f.dst_port);
    v[17:8] = 10'(f.group);
    v[19:18] = 2'(f.action);
    v[25:20] = 6'(drop_of(f));
    v[29:26] = 4'(f.trap);
    v[41:30] = 12'(f.vid);
    v[49:42] = f.ip_proto;
    v[65:50] = f.sport;
    v[81:66] = f.dport;
    v[93:82] = f.present;
    return v;
  endfunction

  function bit word_match(cframe_t f, int w);
    logic [127:0] v[4];
    v[0] = small_of(f);
    v[1] = {32'd0, f.sa, f.da};
    v[2] = f.ips;
    v[3] = f.ipd;
    for (int k = 0; k < 4; k++) if (((v[k] ^ trig[w][2*k]) & trig[w][2*k+1]) != '0) return 1'b0;
    return 1'b1;
  endfunction

  // Bits of a part that are fields (the rest is ignored when written, reads 0).
  function logic [127:0] part_bits(int p);
    if (p < 2) return {34'd0, {94{1'b1}}};
    if (p < 4) return {32'd0, {96{1'b1}}};
    return '1;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Frames
  // ---------------------------------------------------------------------------------------
  cframe_t tmpl[4];  // a frame each trigger word was made from

  function cframe_t rand_frame();
    cframe_t f;
    int unsigned nw;
    int unsigned r;
    f.src_port = $urandom % (nports + 1);
    f.dst_port = $urandom % (nports + 1);
    f.group = ($urandom % 2) ? $urandom % 4 : $urandom % 1024;
    f.action = $urandom % 3;
    f.drop_reason = 6 + $urandom % 13;
    f.trap = $urandom % 16;
    f.vid = ($urandom % 2) ? $urandom % 4 : $urandom % 4096;
    f.trace = 1'($urandom);
    f.trace_id = 16'($urandom);
    f.ts = $urandom;
    f.ip_proto = ($urandom % 2) ? 8'd6 : 8'($urandom);
    f.sport = 16'($urandom);
    f.dport = ($urandom % 2) ? 16'd80 : 16'($urandom);
    f.present = 12'($urandom);
    f.da = {$urandom, $urandom};
    f.sa = {$urandom, $urandom};
    f.ips = {$urandom, $urandom, $urandom, $urandom};
    f.ipd = {$urandom, $urandom, $urandom, $urandom};
    f.err = ($urandom % 10) == 0;
    f.trunc = ($urandom % 2) == 0;
    f.exh = ($urandom % 20) == 0;
    r = $urandom % 10;
    f.clen = (r < 2) ? 1 + $urandom % cb : (r < 8) ? 1 + $urandom % 256 : 1 + $urandom % 1518;
    f.len = ($urandom % 5 == 0) ? $urandom % 16384 : f.clen;
    f.noslot = 1'b0;
    nw = (f.clen + cb - 1) / cb;
    f.b = new[nw * cb];
    foreach (f.b[i]) f.b[i] = 8'($urandom);
    return f;
  endfunction

  // A frame that matches word w (its template with every field outside the mask redrawn).
  function cframe_t match_frame(int w);
    cframe_t f;
    cframe_t t;
    logic [127:0] m;
    f = rand_frame();
    t = tmpl[w];
    m = trig[w][1];
    if (m[3:0] != 0) f.src_port = t.src_port;
    if (m[7:4] != 0) f.dst_port = t.dst_port;
    if (m[17:8] != 0) f.group = t.group;
    if (m[19:18] != 0 || m[25:20] != 0) begin
      f.action = t.action;
      f.drop_reason = t.drop_reason;
    end
    if (m[25:20] != 0) begin
      f.err   = t.err;
      f.trunc = t.trunc;
      f.exh   = t.exh;
    end
    if (m[29:26] != 0) f.trap = t.trap;
    if (m[41:30] != 0) f.vid = t.vid;
    if (m[49:42] != 0) f.ip_proto = t.ip_proto;
    if (m[65:50] != 0) f.sport = t.sport;
    if (m[81:66] != 0) f.dport = t.dport;
    if (m[93:82] != 0) f.present = t.present;
    if (trig[w][3][47:0] != 0) f.da = t.da;
    if (trig[w][3][95:48] != 0) f.sa = t.sa;
    if (trig[w][5] != 0) f.ips = t.ips;
    if (trig[w][7] != 0) f.ipd = t.ipd;
    return f;
  endfunction

  // A random trigger word: one to three fields, full or partial masks, values of a template.
  function void make_word(int w, output logic [127:0] p[8]);
    cframe_t t;
    logic [127:0] v[4];
    logic [127:0] m[4];
    t = rand_frame();
    tmpl[w] = t;
    v[0] = small_of(t);
    v[1] = {32'd0, t.sa, t.da};
    v[2] = t.ips;
    v[3] = t.ipd;
    foreach (m[k]) m[k] = '0;
    for (int n = 0; n < 1 + $urandom % 3; n++) begin
      case ($urandom % 16)
        0: m[0][3:0] = '1;
        1: m[0][7:4] = '1;
        2: m[0][17:8] = ($urandom % 2) ? '1 : 10'($urandom);
        3: m[0][19:18] = '1;
        4: m[0][25:20] = '1;
        5: m[0][29:26] = 4'($urandom);
        6: m[0][41:30] = '1;
        7: m[0][49:42] = '1;
        8: m[0][65:50] = 16'($urandom);
        9: m[0][81:66] = '1;
        10: m[0][93:82] = 12'($urandom);
        11: m[1][47:0] = '1;
        12: m[1][95:48] = {$urandom, 16'hFFFF};
        13: m[2] = '1;
        14: m[3] = {$urandom, $urandom, 64'd0};
        default: m[0][3:0] = '1;
      endcase
    end
    for (int k = 0; k < 4; k++) begin
      // Random bits outside the mask and outside the fields: the written value is ignored there
      p[2*k] = (v[k] & m[k]) | ({$urandom, $urandom, $urandom, $urandom} & ~m[k]);
      p[2*k+1] = m[k] |
          (($urandom % 2) ? ~part_bits(2 * k) & {$urandom, $urandom, $urandom, $urandom} : '0);
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // The model at a frame's join (cycle tj)
  // ---------------------------------------------------------------------------------------
  function void at_join(cframe_t f, longint tj);
    logic [3:0] words;
    logic [127:0] md;
    int unsigned cl;
    n_frames++;
    if (!en) return;
    words = '0;
    for (int w = 0; w < int'(nt); w++) if (wen[w] && word_match(f, w)) words[w] = 1'b1;
    if (words == '0) return;
    n_match++;
    foreach (n_words_match[w]) if (words[w]) n_words_match[w]++;
    if (stopped) begin
      if (norec_full < 16'hFFFF) norec_full++;
      matched_known = 1'b0;
      return;
    end
    if (!triggered) begin
      triggered = 1'b1;
      irq_exp.push_back(tj + 2);
      if (freeze) snap_exp.push_back(tj + 2);
    end
    if (f.noslot) begin
      // Counted and numbered, not written
      if (norec_slot < 16'hFFFF) norec_slot++;
      matched++;
      return;
    end
    cl = (f.clen < 128) ? f.clen : 128;
    md = '0;
    md[31:0] = f.ts;
    md[47:32] = f.trace_id;
    md[63:48] = 16'(matched);
    md[67:64] = 4'(f.src_port);
    md[81:68] = 14'(f.len);
    md[89:82] = 8'(cl);
    md[91:90] = 2'(f.action);
    md[95:92] = 4'(f.dst_port);
    md[105:96] = 10'(f.group);
    md[111:106] = 6'(drop_of(f));
    md[115:112] = 4'(f.trap);
    md[119:116] = words;
    md[120] = f.trace;
    md[127] = 1'b1;
    matched++;
    meta[wptr] = md;
    for (int i = 0; i < 128; i++) ebytes[wptr][i] = (i < int'(cl)) ? f.b[i] : 8'd0;
    written++;
    wptr++;
    if (wptr == ncap) begin
      wptr = 0;
      if (wrap) begin
        wrapped = 1'b1;
      end else begin
        stopped = 1'b1;
        if (irq_exp.size() == 0 || irq_exp[$] != tj + 2) irq_exp.push_back(tj + 2);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // A batch of frames: schedule, then drive cycle by cycle
  // ---------------------------------------------------------------------------------------
  // match_pct: per cent of frames made to match an enabled word; tight: no gaps (one-word
  // frames back to back, a join in every cycle where the order allows); hold: one-word frames,
  // every frame's word and parse result before the first join, so that the frames after the
  // first (spare slots) find no free slot (at most 30 frames: the FIFOs' bound).
  task automatic batch(int n, int match_pct, bit tight = 1'b0, bit hold = 1'b0);
    cframe_t fr[$];
    int res_at[longint];
    int wf_at[longint];  // frame of the word in the cycle
    int wk_at[longint];  // its word number
    int join_at[longint];
    longint tw;
    longint tp;
    longint tj;
    longint t0;
    longint tend;
    longint jq[$];  // joins of the frames before, for the in-flight bound
    t0 = vif.cyc + 2;
    tw = t0;
    tp = t0;
    tj = t0;
    for (int i = 0; i < n; i++) begin
      cframe_t f;
      int unsigned nw;
      int ew[$];
      for (int w = 0; w < int'(nt); w++) if (wen[w]) ew.push_back(w);
      if (ew.size() != 0 && ($urandom % 100) < match_pct) f = match_frame(ew[$urandom%ew.size()]);
      else f = rand_frame();
      if (tight || hold) begin
        f.clen = 1 + $urandom % cb;
        f.b = new[cb];
        foreach (f.b[k]) f.b[k] = 8'($urandom);
        if ($urandom % 5 != 0) f.len = f.clen;
      end
      f.noslot = hold && (i >= int'(nspare));
      fr.push_back(f);
      nw = f.b.size() / cb;
      // At most spare - 2 frames between first word and J1
      if (!hold && jq.size() >= nspare - 2) begin
        longint lim;
        lim = jq[jq.size()-(nspare-2)] + 2;
        if (tw <= lim) tw = lim + 1;
      end
      for (int k = 0; k < int'(nw); k++) begin
        wf_at[tw+k] = i;
        wk_at[tw+k] = k;
      end
      tw = tw + nw;
      tp = (tp + 1 > tw - 1) ? tp + 1 : tw - 1;
      if (!tight) tp += $urandom % 3;
      res_at[tp] = i;
      tj = (tj + 1 > tp + 3) ? tj + 1 : tp + 3;
      if (tj < tw) tj = tw;
      if (!tight) tj += $urandom % 3;
      join_at[tj] = i;
      jq.push_back(tj);
      if (!tight) tw += $urandom % 3;
    end
    if (hold) begin
      // Every join after the last word and parse result
      join_at.delete();
      tj = tp + 3;
      if (tj < tw) tj = tw;
      for (int i = 0; i < n; i++) begin
        join_at[tj] = i;
        tj += 1 + $urandom % 2;
      end
    end
    tend = tj + 5;
    // Drive
    while (vif.cyc < t0 - 1) nedge();
    while (vif.cyc <= tend) begin
      parse_result_t pr;
      cap_tap_t tap;
      logic [511:0] d;
      logic [$bits(parse_result_t)+31:0] rb;
      logic [$bits(cap_tap_t)+31:0] tb;
      longint c;
      nedge();
      c = vif.cyc;
      for (int i = 0; i < $bits(parse_result_t); i += 32) rb[i+:32] = $urandom;
      for (int i = 0; i < $bits(cap_tap_t); i += 32) tb[i+:32] = $urandom;
      pr = parse_result_t'(rb[$bits(parse_result_t)-1:0]);
      tap = cap_tap_t'(tb[$bits(cap_tap_t)-1:0]);
      tap.wvld = 1'b0;
      tap.wfirst = 1'b0;
      tap.joined = 1'b0;
      d = {16{$urandom}};
      vif.res_vld = 1'b0;
      if (res_at.exists(c)) begin
        cframe_t f;
        f = fr[res_at[c]];
        vif.res_vld = 1'b1;
        // The port the frame acts as: its ingress port, or for a pipeline inject frame (from
        // the CPU port) the inject port (chapter "Ingress aggregator", CPU inject header)
        if ($urandom % 4 == 0) begin
          pr.meta.inj_mode = INJ_PIPELINE;
          pr.meta.inj_port = port_t'(f.src_port);
          pr.meta.src_port = port_t'(nports);
        end else begin
          pr.meta.inj_mode = ($urandom % 2) ? INJ_NONE : INJ_DIRECTED;
          pr.meta.src_port = port_t'(f.src_port);
        end
        pr.meta.ts = f.ts;
        pr.meta.trace = f.trace;
        pr.meta.trace_id = f.trace_id;
        pr.present = f.present;
        pr.mac_da = f.da;
        pr.mac_sa = f.sa;
        pr.ip_src = f.ips;
        pr.ip_dst = f.ipd;
        pr.ip_proto = f.ip_proto;
        pr.l4_sport = f.sport;
        pr.l4_dport = f.dport;
      end
      if (wf_at.exists(c)) begin
        cframe_t f;
        int k;
        f = fr[wf_at[c]];
        k = wk_at[c];
        tap.wvld = 1'b1;
        tap.wfirst = (k == 0);
        for (int j = 0; j < int'(cb); j++) d[8*j+:8] = f.b[k*cb+j];
      end
      if (join_at.exists(c)) begin
        cframe_t f;
        f = fr[join_at[c]];
        tap.joined = 1'b1;
        tap.desc.src_port = port_t'(f.src_port);
        tap.desc.dst_port = port_t'(f.dst_port);
        tap.desc.group = group_t'(f.group);
        tap.desc.action = action_e'(f.action);
        tap.desc.drop_reason = drop_reason_e'(f.drop_reason);
        tap.desc.trap_reason = trap_reason_e'(f.trap);
        tap.desc.vid = vid_t'(f.vid);
        tap.desc.len = len_t'(f.len);
        tap.desc.trace = f.trace;
        tap.desc.trace_id = f.trace_id;
        tap.desc.ts = f.ts;
        tap.len = len_t'(f.clen);
        tap.err = f.err;
        tap.err_trunc = f.trunc;
        tap.exhausted = f.exh;
        at_join(f, c);
      end
      vif.res = pr;
      vif.cap_tap = tap;
      vif.cap_data = d;
    end
    nedge();
    vif.res_vld = 1'b0;
    vif.cap_tap = '0;
    repeat (5) nedge();
  endtask

  // ---------------------------------------------------------------------------------------
  // Table access
  // ---------------------------------------------------------------------------------------
  task automatic cacc(logic [7:0] tbl, int unsigned index, bit wr, logic [127:0] wd, bit expect_err,
                      output ta_rsp_t a);
    longint c0;
    longint c1;
    acc(tbl, index, 1'($urandom), wr, wd, a, c0, c1);
    check(c1 >= 0 && c1 - c0 == 3, $sformatf(
          "table %h index %h: answer in cycle %0d, not 3", tbl, index, c1 - c0));
    check(a.err == expect_err && (!expect_err || a.rdata == '0), $sformatf(
          "table %h index %h wr %0b: err %0b rdata %h, expected err %0b",
          tbl,
          index,
          wr,
          a.err,
          a.rdata,
          expect_err
          ));
  endtask

  task automatic ctrl_write(bit e, bit wr_, bit fz, logic [3:0] we, bit clear);
    ta_rsp_t a;
    logic [127:0] w;
    logic [127:0] x;
    w = {$urandom, $urandom, $urandom, 23'($urandom), clear, we, 1'($urandom), fz, wr_, e};
    cacc(TBL_CFG, 0, 1'b1, w, 1'b0, a);
    en = e;
    wrap = wr_;
    freeze = fz;
    wen = we & 4'((1 << nt) - 1);
    if (clear) clear_model();
    x = '0;
    x[0] = en;
    x[1] = wrap;
    x[2] = freeze;
    x[7:4] = wen;
    check(a.rdata == x, $sformatf("CTRL write answer %h, expected %h", a.rdata, x));
    cacc(TBL_CFG, 0, 1'b0, '0, 1'b0, a);
    check(a.rdata == x, $sformatf("CTRL read %h, expected %h", a.rdata, x));
  endtask

  task automatic words_write();
    for (int w = 0; w < int'(nt); w++) begin
      logic [127:0] p[8];
      make_word(w, p);
      for (int k = 0; k < 8; k++) begin
        ta_rsp_t a;
        cacc(TBL_CFG, 16 + 8 * w + k, 1'b1, p[k], 1'b0, a);
        trig[w][k] = p[k] & part_bits(k);
        cacc(TBL_CFG, 16 + 8 * w + k, 1'b0, '0, 1'b0, a);
        check(
            a.rdata == trig[w][k], $sformatf(
            "trigger word %0d part %0d: %h, written %h (fields %h)", w, k, a.rdata, p[k], trig[w][k]
            ));
      end
    end
  endtask

  task automatic status_check();
    ta_rsp_t a;
    cacc(TBL_CFG, 1, 1'b0, '0, 1'b0, a);
    check(
        a.rdata[15:0] == 16'(wptr) && a.rdata[16] == wrapped && a.rdata[17] == stopped &&
            a.rdata[18] == triggered && a.rdata[19] == (en && !stopped) && a.rdata[31:20] == 0,
        $sformatf(
        "STATUS %h: WPTR %0d WRAPPED %0b STOPPED %0b TRIGGERED %0b ARMED %0b expected",
        a.rdata[31:0],
        wptr,
        wrapped,
        stopped,
        triggered,
        en && !stopped
        ));
    check(
        a.rdata[63:32] == 32'(written) && (!matched_known || a.rdata[95:64] == 32'(matched)) &&
            a.rdata[111:96] == 16'(norec_full) && a.rdata[127:112] == 16'(norec_slot),
        $sformatf(
        "STATUS: WRITTEN %0d MATCHED %0d NOREC_FULL %0d NOREC_SLOT %0d, model %0d %0d %0d %0d",
        a.rdata[63:32],
        a.rdata[95:64],
        a.rdata[111:96],
        a.rdata[127:112],
        written,
        matched,
        norec_full,
        norec_slot
        ));
  endtask

  // Every entry (or a sample of n): metadata and the eight byte chunks.
  task automatic entries_check(int n = -1);
    for (int i = 0; i < int'(ncap); i++) begin
      int e;
      ta_rsp_t a;
      e = (n < 0) ? i : $urandom % ncap;
      if (n >= 0 && i >= n) break;
      cacc(TBL_META, e, 1'b0, '0, 1'b0, a);
      check(a.rdata == meta[e], $sformatf("entry %0d metadata %h, model %h", e, a.rdata, meta[e]));
      for (int k = 0; k < 8; k++) begin
        logic [127:0] x;
        for (int j = 0; j < 16; j++) x[8*j+:8] = ebytes[e][16*k+j];
        cacc(TBL_BYTES, e * 8 + k, 1'b0, '0, 1'b0, a);
        check(a.rdata == x, $sformatf(
              "entry %0d bytes %0d to %0d: %h, model %h", e, 16 * k, 16 * k + 15, a.rdata, x));
      end
    end
  endtask

  task automatic irq_check();
    repeat (5) nedge();
    check(irq_seen == irq_exp, $sformatf(
          "IRQ_OBS_CAPTURE pulses in cycles %p, expected %p", irq_seen, irq_exp));
    irq_seen.delete();
    irq_exp.delete();
  endtask

  task automatic refused();
    ta_rsp_t a;
    cacc(TBL_CFG, 1, 1'b1, '1, 1'b1, a);
    cacc(TBL_CFG, 2, 1'b1, '1, 1'b1, a);
    cacc(TBL_CFG, 3 + $urandom % 13, 1'($urandom), '0, 1'b1, a);
    cacc(TBL_CFG, 16 + 8 * nt + $urandom % (48 - 8 * nt), 1'($urandom), '0, 1'b1, a);
    cacc(TBL_CFG, (1 << (6 + $urandom % 14)) | ($urandom % 3), 1'b0, '0, 1'b1, a);
    cacc(TBL_META, $urandom % ncap, 1'b1, '1, 1'b1, a);
    cacc(TBL_META, ncap + $urandom % ncap, 1'b0, '0, 1'b1, a);
    cacc(TBL_BYTES, $urandom % (ncap * 8), 1'b1, '1, 1'b1, a);
    cacc(TBL_BYTES, ncap * 8 + $urandom % (ncap * 8), 1'b0, '0, 1'b1, a);
  endtask

  virtual task body();
    ta_rsp_t a;
    ts_base = $urandom;
    fork
      irq_mon();
    join_none
    wait_init();
    // Reset values
    cacc(TBL_CFG, 0, 1'b0, '0, 1'b0, a);
    check(a.rdata == '0, $sformatf("CTRL after reset %h", a.rdata));
    status_check();
    cacc(TBL_CFG, 2, 1'b0, '0, 1'b0, a);
    check(a.rdata[15:0] == 16'(ncap) && a.rdata[19:16] == 4'(nt) && a.rdata[31:24] == 8'(nspare),
          $sformatf(
          "CAPS %h: %0d entries, %0d words, %0d spare slots expected", a.rdata, ncap, nt, nspare));
    for (int w = 0; w < int'(nt); w++) begin
      for (int k = 0; k < 8; k++) begin
        cacc(TBL_CFG, 16 + 8 * w + k, 1'b0, '0, 1'b0, a);
        check(a.rdata == '0, "trigger word not zero after reset");
      end
    end
    entries_check();
    refused();
    // Disarmed: nothing is evaluated
    words_write();
    batch(60, 60);
    status_check();
    for (int r = 0; r < int'(rounds); r++) begin
      // One-shot past the last entry
      if (r > 0) words_write();
      ctrl_write(1'b1, 1'b0, 1'b0, 4'($urandom | 1), 1'b1);
      while (!stopped) batch(50, 70);
      batch(40, 70);
      status_check();
      entries_check();
      irq_check();
      // Wrap past two rounds, then frames back to back
      words_write();
      ctrl_write(1'b1, 1'b1, 1'b0, 4'($urandom | 2), 1'b1);
      while (written < 2 * ncap + ncap / 3) batch(50, 70);
      batch(3 * ncap, 70, 1'b1);
      status_check();
      entries_check();
      irq_check();
    end
    // A word with mask zero matches every frame; no word enabled matches none
    for (int k = 0; k < 8; k++) begin
      logic [127:0] wd;
      wd = (k % 2) ? '0 : {$urandom, $urandom, $urandom, $urandom};
      cacc(TBL_CFG, 16 + k, 1'b1, wd, 1'b0, a);
      trig[0][k] = wd & part_bits(k);
    end
    ctrl_write(1'b1, 1'b1, 1'b0, 4'b0001, 1'b1);
    batch(40, 0);
    status_check();
    check(written == 40, "a word with mask zero did not match every frame");
    entries_check(20);
    // Many matching frames between first word and join (30 frames, 32 spare slots in both
    // configurations): every one recorded, NOREC_SLOT 0; then every slot is free again
    ctrl_write(1'b1, 1'b1, 1'b0, 4'b0001, 1'b1);
    batch((nspare + 4 > 30) ? 30 : nspare + 4, 0, 1'b0, 1'b1);
    status_check();
    entries_check();
    batch(nspare - 2, 0);
    status_check();
    entries_check();
    ctrl_write(1'b1, 1'b1, 1'b0, 4'b0000, 1'b1);
    batch(40, 0);
    status_check();
    ctrl_write(1'b0, 1'b1, 1'b0, 4'b0001, 1'b0);
    batch(40, 0);
    status_check();
    irq_check();
    // FREEZE with events on every class: the first match after CLEAR takes the snapshot
    words_write();
    set_all(100, 30);
    gen_on = 1'b1;
    for (int k = 0; k < 3; k++) begin
      int unsigned c0;
      c0 = snap_count;
      ctrl_write(1'b1, 1'b1, 1'b1, 4'($urandom | 1), 1'b1);
      snap_exp.delete();
      batch(30, 50);
      check(snap_exp.size() == 1, "no frame matched in the freeze batch");
      if (snap_exp.size() == 1) snap_taken(snap_exp[0]);
      ctrl_check(-1);
      for (int i = 0; i < 30; i++) begin
        int t;
        t = $urandom % 7;
        snap_read(CNT_TBL[t], cnt_index(t));
      end
      check(snap_count == (c0 + snap_exp.size()) % 256, "snapshots other than the freeze");
      status_check();
      irq_check();
    end
    gen_on = 1'b0;
    // Reset: every register back to zero
    repeat (10) nedge();
    unit_reset();
    en = 1'b0;
    wrap = 1'b0;
    freeze = 1'b0;
    wen = '0;
    for (int w = 0; w < 4; w++) for (int k = 0; k < 8; k++) trig[w][k] = '0;
    clear_model();
    wait_init(1'b0);
    cacc(TBL_CFG, 0, 1'b0, '0, 1'b0, a);
    check(a.rdata == '0, "CTRL not zero after the reset");
    status_check();
    entries_check(10);
    words_write();
    ctrl_write(1'b1, 1'b0, 1'b0, 4'b0011, 1'b1);
    batch(100, 70);
    status_check();
    entries_check();
    irq_check();
    $display("cap: %0d frames, %0d matched (per word %p), %0d records written in the last phase",
             n_frames, n_match, n_words_match, written);
    check(n_match > 3 * ncap, "too few matching frames");
  endtask
endclass : ita_obs_test_cap
