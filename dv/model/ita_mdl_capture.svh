// ita_mdl_capture: the capture buffer of the observability unit as the reference model
// predicts it, written from the chapter "Observability unit", section "Capture buffer"
// (trigger, record, tables, modes, counter freeze).
//
// Trigger words (match value and mask of the chapter's layout: the small fields of parts 0
// and 1, MAC_DA and MAC_SA of parts 2 and 3, IP_SRC and IP_DST of parts 4 to 7) are set in
// trig[] and written by the test; match() evaluates one frame's prediction (ita_mdl_expect)
// against the enabled words: the decision fields from the descriptor (source port,
// destination port, group, action, trap reason, ingress VID) and the drop reason at the join
// (error marks first: DROP_OVERSIZE, DROP_MAC_ERROR, then the descriptor's drop reason for
// ACT_DROP, else DROP_NONE), the parse-side fields from the parse result. Only frames that
// reach the parser are evaluated (an aggregator drop never reaches the join).
// A word whose mask selects a parse-side field that the parser chapter does not fix for the
// frame (a field of a header that is not present, or a presence bit of a malformed header:
// the reference parse's care masks) makes the outcome uncertain: match() reports it, and the
// test treats such a frame as one that may or may not match.
// record() gives the bytes (the first min(length, 128) bytes of the frame as the buffer
// manager stores it: the inject header removed, truncated at the port maximum) and the
// metadata fields the model predicts (TS is the ingress timestamp, which the model does not
// know; SEQ is the frame's number among the matching frames, which the test assigns from
// the order it observes).
class ita_mdl_capture;
  // One trigger word: value and mask of each part (128 bits each, the chapter's layout)
  typedef struct {
    bit [127:0] small_v;
    bit [127:0] small_m;
    bit [127:0] mac_v;
    bit [127:0] mac_m;
    bit [127:0] ips_v;
    bit [127:0] ips_m;
    bit [127:0] ipd_v;
    bit [127:0] ipd_m;
  } word_t;
  // Record metadata (TBL_OBS_CAP_META) as fields
  typedef struct {
    bit [31:0] ts;
    bit [15:0] trace_id;
    bit [15:0] seq;
    bit [3:0]  src_port;
    bit [13:0] len;
    bit [7:0]  cap_len;
    bit [1:0]  action;
    bit [3:0]  dst_port;
    bit [9:0]  group;
    bit [5:0]  drop;
    bit [3:0]  trap;
    bit [3:0]  words;
    bit        trace;
    bit        valid;
  } meta_t;
  localparam int unsigned REC_B = 128;
  // Small-field positions (parts 0 and 1)
  localparam int unsigned SF_SRC_PORT = 0;
  localparam int unsigned SF_DST_PORT = 4;
  localparam int unsigned SF_GROUP = 8;
  localparam int unsigned SF_ACTION = 18;
  localparam int unsigned SF_DROP = 20;
  localparam int unsigned SF_TRAP = 26;
  localparam int unsigned SF_VID = 30;
  localparam int unsigned SF_IP_PROTO = 42;
  localparam int unsigned SF_L4_SPORT = 50;
  localparam int unsigned SF_L4_DPORT = 66;
  localparam int unsigned SF_PRESENT = 82;
  localparam int unsigned SF_END = 94;

  ita_mdl_cfg        cfg;
  int unsigned       nwords;  // trigger words of the configuration
  word_t             trig                                          [4];
  bit          [3:0] word_en;

  function new(ita_mdl_cfg c, int unsigned n);
    cfg    = c;
    nwords = n;
    foreach (trig[i]) trig[i] = '{default: '0};
    word_en = '0;
  endfunction

  // The small fields of one frame in the layout of parts 0 and 1.
  static function bit [127:0] small_of(ita_pkg::pkt_desc_t d, ita_pkg::drop_reason_e drop,
                                       ita_pkg::parse_result_t pr);
    bit [127:0] s;
    s = '0;
    s[SF_SRC_PORT+:4] = d.src_port;
    s[SF_DST_PORT+:4] = d.dst_port;
    s[SF_GROUP+:10] = d.group;
    s[SF_ACTION+:2] = d.action;
    s[SF_DROP+:6] = drop;
    s[SF_TRAP+:4] = d.trap_reason;
    s[SF_VID+:12] = d.vid;
    s[SF_IP_PROTO+:8] = pr.ip_proto;
    s[SF_L4_SPORT+:16] = pr.l4_sport;
    s[SF_L4_DPORT+:16] = pr.l4_dport;
    s[SF_PRESENT+:12] = pr.present;
    return s;
  endfunction

  // The drop reason at the join (see the header).
  static function ita_pkg::drop_reason_e join_drop(ita_mdl_expect x);
    if (x.drop_class == ita_mdl_expect::DCLS_CORE &&
        x.reason inside {ita_pkg::DROP_OVERSIZE, ita_pkg::DROP_MAC_ERROR})
      return x.reason;
    if (x.desc.action == ita_pkg::ACT_DROP) return x.desc.drop_reason;
    return ita_pkg::DROP_NONE;
  endfunction

  // The bits of the small-field part that the reference parse fixes for this frame: every
  // decision field, and a parse-side field where the parse cares for it.
  static function bit [127:0] small_care(ita_mdl_parser p);
    bit [127:0] c;
    c = '0;
    c[SF_IP_PROTO-1:0] = '1;
    if (p.field_care[ita_mdl_parser::F_IP_PROTO]) c[SF_IP_PROTO+:8] = '1;
    if (p.field_care[ita_mdl_parser::F_SPORT]) c[SF_L4_SPORT+:16] = '1;
    if (p.field_care[ita_mdl_parser::F_DPORT]) c[SF_L4_DPORT+:16] = '1;
    c[SF_PRESENT+:12] = p.present_care;
    return c;
  endfunction

  // Words that match the frame (bit w), and words whose outcome the parse leaves open.
  function void match(ita_mdl_expect x, output bit [3:0] hit, output bit [3:0] open);
    byte unsigned d[$];
    ita_mdl_parser p;
    bit [127:0] sv;
    bit [127:0] sc;
    bit [127:0] mv;
    bit [127:0] mc;
    bit [127:0] isc;
    bit [127:0] idc;
    hit  = '0;
    open = '0;
    if (!x.parsed) return;
    d  = x.frm.data[0:x.rx_len-1];
    p  = ita_mdl_parser::parse_full(d);
    sv = small_of(x.desc, join_drop(x), x.pr);
    sc = small_care(p);
    mv = {32'd0, x.pr.mac_sa, x.pr.mac_da};
    mc = '0;
    if (p.field_care[ita_mdl_parser::F_MAC_DA]) mc[47:0] = '1;
    if (p.field_care[ita_mdl_parser::F_MAC_SA]) mc[95:48] = '1;
    isc = p.field_care[ita_mdl_parser::F_IP_SRC] ? '1 : '0;
    idc = p.field_care[ita_mdl_parser::F_IP_DST] ? '1 : '0;
    for (int unsigned w = 0; w < nwords; w++) begin
      bit [127:0] sm;
      bit [127:0] mm;
      bit [127:0] im;
      bit [127:0] jm;
      bit decided_miss;
      bit unsure;
      if (!word_en[w]) continue;
      sm = trig[w].small_m;
      sm[127:SF_END] = '0;
      mm = trig[w].mac_m;
      mm[127:96] = '0;
      im = trig[w].ips_m;
      jm = trig[w].ipd_m;
      // A cared field that differs decides a miss; an uncared masked field leaves it open.
      decided_miss = (((sv ^ trig[w].small_v) & sm & sc) != '0) ||
          (((mv ^ trig[w].mac_v) & mm & mc) != '0) ||
          (((x.pr.ip_src ^ trig[w].ips_v) & im & isc) != '0) ||
          (((x.pr.ip_dst ^ trig[w].ipd_v) & jm & idc) != '0);
      unsure = ((sm & ~sc) != '0) || ((mm & ~mc) != '0) || ((im & ~isc) != '0) ||
          ((jm & ~idc) != '0);
      if (decided_miss) continue;
      if (unsure) open[w] = 1'b1;
      else hit[w] = 1'b1;
    end
  endfunction

  // The record of a matching frame: bytes and metadata (ts and seq left 0, see the header).
  function void record(ita_mdl_expect x, bit [3:0] words, output meta_t m,
                       output byte unsigned b[REC_B]);
    int unsigned n;
    n = (x.rx_len < REC_B) ? x.rx_len : REC_B;
    foreach (b[i]) b[i] = (i < n) ? x.frm.data[i] : 8'd0;
    m          = '{default: '0};
    m.trace_id = x.desc.trace_id;
    m.src_port = x.desc.src_port;
    m.len      = x.desc.len;
    m.cap_len  = 8'(n);
    m.action   = x.desc.action;
    m.dst_port = x.desc.dst_port;
    m.group    = x.desc.group;
    m.drop     = join_drop(x);
    m.trap     = x.desc.trap_reason;
    m.words    = words;
    m.trace    = x.desc.trace;
    m.valid    = 1'b1;
  endfunction

  // Metadata word of TBL_OBS_CAP_META to fields (the chapter's layout).
  static function meta_t meta_decode(bit [127:0] w);
    meta_t m;
    m.ts       = w[31:0];
    m.trace_id = w[47:32];
    m.seq      = w[63:48];
    m.src_port = w[67:64];
    m.len      = w[81:68];
    m.cap_len  = w[89:82];
    m.action   = w[91:90];
    m.dst_port = w[95:92];
    m.group    = w[105:96];
    m.drop     = w[111:106];
    m.trap     = w[115:112];
    m.words    = w[119:116];
    m.trace    = w[120];
    m.valid    = w[127];
    return m;
  endfunction

  // Fields the model predicts, compared: "" when equal, else the first difference.
  // dst_port only with ACT_FORWARD and group only with ACT_GROUP (the descriptor carries the
  // field for that action only); ts and seq are the test's.
  static function string meta_diff(meta_t got, meta_t exp);
    if (got.valid != exp.valid) return $sformatf("VALID %0d, expected %0d", got.valid, exp.valid);
    if (got.trace_id != exp.trace_id)
      return $sformatf("TRACE_ID %0d, expected %0d", got.trace_id, exp.trace_id);
    if (got.src_port != exp.src_port)
      return $sformatf("SRC_PORT %0d, expected %0d", got.src_port, exp.src_port);
    if (got.len != exp.len) return $sformatf("LEN %0d, expected %0d", got.len, exp.len);
    if (got.cap_len != exp.cap_len)
      return $sformatf("CAP_LEN %0d, expected %0d", got.cap_len, exp.cap_len);
    if (got.action != exp.action)
      return $sformatf("ACTION %0d, expected %0d", got.action, exp.action);
    if (exp.action == ita_pkg::ACT_FORWARD && got.dst_port != exp.dst_port)
      return $sformatf("DST_PORT %0d, expected %0d", got.dst_port, exp.dst_port);
    if (exp.action == ita_pkg::ACT_GROUP && got.group != exp.group)
      return $sformatf("GROUP %0d, expected %0d", got.group, exp.group);
    if (got.drop != exp.drop) return $sformatf("DROP %0d, expected %0d", got.drop, exp.drop);
    if (got.trap != exp.trap) return $sformatf("TRAP %0d, expected %0d", got.trap, exp.trap);
    if (got.words != exp.words) return $sformatf("WORDS %01h, expected %01h", got.words, exp.words);
    if (got.trace != exp.trace) return $sformatf("TRACE %0d, expected %0d", got.trace, exp.trace);
    return "";
  endfunction
endclass : ita_mdl_capture
