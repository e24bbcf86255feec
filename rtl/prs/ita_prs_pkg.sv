// ita_prs_pkg: types and elaboration-time functions of the header parser (PRS).
//
// The pipeline record prs_rec_t is the one interface shared by every parser stage: the data
// word, and for each of the two packets a word can carry (the tail of the packet that started
// in an earlier word, the head of the packet that starts in it) the word's packet offset, the
// next header's offset, position and type, and the fields gathered so far.
// The functions compute, from the aligned start lanes and the header sizes that can precede a
// header, the window offsets a header can start at, the byte positions of the core word that
// a field byte can occupy, whether a stage can meet the same header type of two packets in one
// word, and the segments (stages between two registers) that the register mask forms.
package ita_prs_pkg;

  import ita_cfg_pkg::*;
  import ita_pkg::*;

  // -----------------------------------------------------------------------------------------
  // Stages, in header order; bit i of the register mask is the boundary after stage i
  // -----------------------------------------------------------------------------------------
  localparam int unsigned NSTG = 9;
  localparam int unsigned STG_ETH = 0;
  localparam int unsigned STG_VLAN0 = 1;
  localparam int unsigned STG_VLAN1 = 2;
  localparam int unsigned STG_MPLS0 = 3;
  localparam int unsigned STG_MPLS1 = 4;
  localparam int unsigned STG_L3 = 5;
  localparam int unsigned STG_EXT0 = 6;
  localparam int unsigned STG_EXT1 = 7;
  localparam int unsigned STG_L4 = 8;

  // -----------------------------------------------------------------------------------------
  // Header sizes (bytes), size units and the field offsets the stages compute with
  // -----------------------------------------------------------------------------------------
  localparam int unsigned ETH_HDR_B = 14;  // destination, source, EtherType
  localparam int unsigned ETH_TYPE_OFS = 12;  // EtherType, two bytes
  localparam int unsigned VLAN_TAG_B = 4;  // TCI, EtherType
  localparam int unsigned MPLS_LSE_B = 4;  // one label stack entry
  localparam int unsigned IP_WORD_B = 4;  // unit of the IPv4 IHL, TCP data offset, AH length
  localparam int unsigned IPV4_HDR_MIN_B = 20;  // IHL 5
  localparam int unsigned IPV4_HDR_MAX_B = 60;  // IHL 15
  localparam int unsigned IPV4_IHL_MIN = IPV4_HDR_MIN_B / IP_WORD_B;
  localparam int unsigned IPV6_HDR_B = 40;
  localparam int unsigned EXT_UNIT_B = 8;  // IPv6 extension header: (length + 1) units
  localparam int unsigned EXT_HDR_MIN_B = EXT_UNIT_B;
  localparam int unsigned EXT_HDR_MAX_B = 256 * EXT_UNIT_B;
  localparam int unsigned AH_HDR_MAX_B = 257 * IP_WORD_B;  // AH: (length + 2) words
  localparam int unsigned TCP_HDR_MIN_B = 20;  // data offset 5
  localparam int unsigned TCP_DOFF_MIN = TCP_HDR_MIN_B / IP_WORD_B;
  localparam int unsigned TCP_DOFF_OFS = 12;  // data offset in bits 7:4
  localparam int unsigned TCP_FLAGS_OFS = 13;
  localparam int unsigned UDP_HDR_B = 8;
  localparam logic [3:0] IPV4_VERSION = 4'd4;  // first nibble of an IPv4 header
  localparam logic [3:0] IPV6_VERSION = 4'd6;

  // Last byte (offset in the header) each stage reads, for the collision analysis: Ethernet
  // type, VLAN tag, MPLS entry plus the first byte after it, IPv4 header with options, IPv6
  // extension header next-header/length/fragment words, TCP flags.
  localparam int unsigned HI_ETH = ETH_HDR_B - 1;
  localparam int unsigned HI_VLAN = VLAN_TAG_B - 1;
  localparam int unsigned HI_MPLS = MPLS_LSE_B;
  localparam int unsigned HI_L3 = IPV4_HDR_MAX_B - 1;
  localparam int unsigned HI_EXT = 3;
  localparam int unsigned HI_L4 = TCP_FLAGS_OFS;

  // Last byte read of a full stack (Ethernet, two tags, two labels, IPv6, two 8-byte
  // extension headers, TCP): the TCP flags byte, frame offset 99.
  localparam int unsigned FULL_STACK_HI = ETH_HDR_B + 2 * VLAN_TAG_B + 2 * MPLS_LSE_B +
      IPV6_HDR_B + 2 * EXT_HDR_MIN_B + TCP_FLAGS_OFS;

  // -----------------------------------------------------------------------------------------
  // Widths
  // -----------------------------------------------------------------------------------------
  localparam int unsigned WIN_B = PARSE_WINDOW_B;  // parse window, bytes
  localparam int unsigned POS_W = 12;  // signed byte position relative to a word
  localparam int unsigned HOFS_W = 9;  // header offset in the frame, 0..511
  localparam int unsigned SUM_W = 12;  // header offset plus header size (size up to 2048)
  localparam int unsigned SEQ_W = 8;  // packet sequence number (order assertions)
  localparam int unsigned CS_W = 21;  // IPv4 header sum before folding: 30 words of 16 bits
  localparam int unsigned FB_MAX = 64;  // field bytes a stage may extract from one header
  localparam int unsigned WOFS_SAT = 1024;  // word offset saturates here, past the window

  typedef logic signed [POS_W-1:0] rpos_t;
  typedef logic [HOFS_W-1:0] hofs_t;
  typedef logic [SUM_W-1:0] hsum_t;
  typedef logic [WIN_B-1:0] off_set_t;  // bit h: a header can start at window offset h
  typedef logic [MAX_CORE_B-1:0] pos_set_t;  // bit p: a byte can sit at word position p
  typedef logic [FB_MAX-1:0][7:0] hbytes_t;  // bytes 0.. of one header
  typedef logic [NSTG-1:0] stg_vec_t;

  // -----------------------------------------------------------------------------------------
  // Header types a stage hands to the next
  // -----------------------------------------------------------------------------------------
  typedef enum logic [3:0] {
    NT_NONE = 4'd0,  // chain ended: no further header
    NT_ETH  = 4'd1,
    NT_VLAN = 4'd2,  // a tag follows (outer: TPID 0x8100 or 0x88A8, inner: 0x8100)
    NT_MPLS = 4'd3,
    NT_IPV4 = 4'd4,
    NT_IPV6 = 4'd5,
    NT_EXT  = 4'd6,  // IPv6 extension header, kind in nxt_proto
    NT_TCP  = 4'd7,
    NT_UDP  = 4'd8
  } nxt_type_e;

  localparam logic [15:0] ETYPE_VLAN = 16'h8100;
  localparam logic [15:0] ETYPE_QINQ = 16'h88A8;
  localparam logic [15:0] ETYPE_MPLS_UC = 16'h8847;
  localparam logic [15:0] ETYPE_MPLS_MC = 16'h8848;
  localparam logic [15:0] ETYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETYPE_IPV6 = 16'h86DD;

  localparam logic [7:0] PROTO_HOPOPT = 8'd0;
  localparam logic [7:0] PROTO_TCP = 8'd6;
  localparam logic [7:0] PROTO_UDP = 8'd17;
  localparam logic [7:0] PROTO_ROUTING = 8'd43;
  localparam logic [7:0] PROTO_FRAGMENT = 8'd44;
  localparam logic [7:0] PROTO_AH = 8'd51;
  localparam logic [7:0] PROTO_DSTOPTS = 8'd60;

  // -----------------------------------------------------------------------------------------
  // Pipeline record
  // -----------------------------------------------------------------------------------------
  // One packet in one word. Positions: a header at frame offset h sits at byte h - wofs of
  // the word (nxt_r); a byte belongs to this word when 0 <= position < core bytes.
  typedef struct packed {
    logic             act;        // the packet is in this word and taken in this pass
    logic             last;       // the packet's last byte is in this word
    rpos_t            wofs;       // frame offset of the word's byte 0 (negative: start lane)
    logic [SEQ_W-1:0] seq;        // packet number, for the order assertions
    logic             nxt_vld;    // headers resolved so far: next type and offset known
    nxt_type_e        nxt_type;   // type of the next header
    logic [7:0]       nxt_proto;  // IP protocol number of the next header (NT_EXT kind)
    hofs_t            nxt_h;      // frame offset of the next header
    rpos_t            nxt_r;      // position of the next header relative to this word
    hofs_t            pay;        // first byte after the last header parsed
    parse_result_t    res;        // fields gathered so far (meta from the first word)
  } prs_slot_t;

  // IPv4 header checksum in flight: lanes of this word inside the header, then the carry-save
  // partial of their sum, then the sum accumulated over the header's words.
  typedef struct packed {
    logic                    vld;     // this word holds bytes of an IPv4 header
    logic                    slot_h;  // ... of the head packet (else the tail packet)
    logic                    first;   // the header starts in this word
    logic                    last;    // the header ends in this word
    logic [MAX_CORE_B/2-1:0] mask;    // 16-bit lanes of the word inside the header
    logic [CS_W-1:0]         ps;      // partial sum (carry-save sum vector)
    logic [CS_W-1:0]         pc;      // partial sum (carry-save carry vector)
    logic [CS_W-1:0]         acc;     // sum of the header's lanes up to this word
  } prs_csum_t;

  typedef struct packed {
    logic                    vld;    // a word is in this pass
    logic [MAX_CORE_B*8-1:0] data;   // the core word (upper bytes zero in narrow cores)
    byte_idx_t               t_end;  // last byte position of the tail packet in this word
    prs_csum_t               csum;
    prs_slot_t               t;      // tail packet: started in an earlier word
    prs_slot_t               h;      // head packet: starts in this word
  } prs_rec_t;

  // -----------------------------------------------------------------------------------------
  // Signed position helpers (every compare of a position is signed)
  // -----------------------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  // Offsets added to a position are small; the upper bits of the integer are not read.
  function automatic rpos_t radd(rpos_t r, int d);
    return r + rpos_t'(d);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic rpos_t radd_sz(rpos_t r, hsum_t sz);
    return r + rpos_t'(sz);
  endfunction

  // -----------------------------------------------------------------------------------------
  // Slot updates shared by the stages
  // -----------------------------------------------------------------------------------------
  function automatic prs_slot_t slot_mal(prs_slot_t s, malformed_e cause);
    prs_slot_t o;
    o = s;
    if (o.res.mal_cause == MAL_NONE) begin
      o.res.mal_cause = cause;
      o.res.malformed = 1'b1;
    end
    return o;
  endfunction

  // The chain ends here (no further header).
  function automatic prs_slot_t slot_end(prs_slot_t s);
    prs_slot_t o;
    o = s;
    o.nxt_vld = 1'b1;
    o.nxt_type = NT_NONE;
    return o;
  endfunction

  // Header past the frame end: malformed, chain ends.
  function automatic prs_slot_t slot_trunc(prs_slot_t s);
    return slot_end(slot_mal(s, MAL_TRUNCATED));
  endfunction

  // Header past the window or deeper than the stack: parse stops, no malformed mark.
  function automatic prs_slot_t slot_stop(prs_slot_t s);
    prs_slot_t o;
    o = slot_end(s);
    o.res.parse_stop = 1'b1;
    return o;
  endfunction

  // Still waiting for bytes of this header: nothing after it is known yet.
  function automatic prs_slot_t slot_wait(prs_slot_t s);
    prs_slot_t o;
    o = s;
    o.nxt_vld = 1'b0;
    return o;
  endfunction

  // The header at nxt_h is complete, sz bytes long, followed by a header of type t.
  function automatic prs_slot_t slot_next(prs_slot_t s, nxt_type_e t, logic [7:0] proto, hsum_t sz);
    prs_slot_t o;
    /* verilator lint_off UNUSEDSIGNAL */
    // An end past offset 511 is past the window: the caller has stopped the parse before.
    hsum_t     e;
    /* verilator lint_on UNUSEDSIGNAL */
    o = s;
    e = hsum_t'(s.nxt_h) + sz;
    o.nxt_vld = 1'b1;
    o.nxt_type = t;
    o.nxt_proto = proto;
    o.nxt_h = hofs_t'(e);
    o.nxt_r = radd_sz(s.nxt_r, sz);
    o.pay = hofs_t'(e);
    return o;
  endfunction

  // As slot_next for a header with one possible frame offset: the next header starts at the
  // constant frame offset e, its position is e - wofs (one subtract from the word offset, not
  // an add chained behind the previous stage's).
  function automatic prs_slot_t slot_next_at(prs_slot_t s, nxt_type_e t, hofs_t e);
    prs_slot_t o;
    o = s;
    o.nxt_vld = 1'b1;
    o.nxt_type = t;
    o.nxt_proto = 8'd0;
    o.nxt_h = hofs_t'(e);
    o.nxt_r = rpos_t'(e) - s.wofs;
    o.pay = hofs_t'(e);
    return o;
  endfunction

  // As slot_next for a size k + v, k a constant: adds the constant to the offset and the
  // position first, so that only one add follows the byte multiplexer that gives v.
  function automatic prs_slot_t slot_next_kv(prs_slot_t s, nxt_type_e t, logic [7:0] proto,
                                             hsum_t k, hsum_t v);
    prs_slot_t o;
    /* verilator lint_off UNUSEDSIGNAL */
    // An end past offset 511 is past the window: the caller has stopped the parse before.
    hsum_t     e;
    /* verilator lint_on UNUSEDSIGNAL */
    o = s;
    e = (hsum_t'(s.nxt_h) + k) + v;
    o.nxt_vld = 1'b1;
    o.nxt_type = t;
    o.nxt_proto = proto;
    o.nxt_h = hofs_t'(e);
    o.nxt_r = radd_sz(radd_sz(s.nxt_r, k), v);
    o.pay = hofs_t'(e);
    return o;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // These read the header offset and the frame length of the slot only.
  // Header of sz bytes at nxt_h: 1 when it ends past the frame.
  function automatic logic past_frame(prs_slot_t s, hsum_t sz);
    return (LEN_W'(hsum_t'(s.nxt_h) + sz)) > s.res.meta.len;
  endfunction

  // Header of sz bytes at nxt_h: 1 when it ends past the parse window.
  function automatic logic past_window(prs_slot_t s, hsum_t sz);
    return (hsum_t'(s.nxt_h) + sz) > hsum_t'(WIN_B);
  endfunction

  // Room left after the constant part k of a header, against which a size read from the
  // header is compared: the room is computed from registered fields while the byte
  // multiplexer settles, so only a compare follows it (no add after the multiplexer on the
  // decision path). Negative room: even the constant part does not fit.
  typedef logic signed [16:0] room_t;

  // Frame bytes after nxt_h + k.
  function automatic room_t room_frame(prs_slot_t s, int k);
    return room_t'(s.res.meta.len) - room_t'(s.nxt_h) - room_t'(k);
  endfunction

  // Window bytes after nxt_h + k.
  function automatic room_t room_win(prs_slot_t s, int k);
    return room_t'(WIN_B) - room_t'(s.nxt_h) - room_t'(k);
  endfunction

  // Word bytes (of a word of wb bytes) after position nxt_r + k.
  function automatic room_t room_word(prs_slot_t s, int wb, int k);
    return room_t'(wb) - room_t'(s.nxt_r) - room_t'(k);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Bytes 0..n-1 of a header, as a field-byte mask of a stage.
  function automatic logic [FB_MAX-1:0] byte_mask(int unsigned n);
    logic [FB_MAX-1:0] m;
    m = '0;
    for (int unsigned i = 0; (i < n) && (i < FB_MAX); i++) m[i] = 1'b1;
    return m;
  endfunction

  // A size v does not fit the room.
  function automatic logic exceeds(logic [15:0] v, room_t room);
    return room_t'({1'b0, v}) > room;
  endfunction

  // EtherType after Ethernet or a tag: next header type (tags handled by the caller).
  function automatic nxt_type_e etype_next(logic [15:0] et);
    nxt_type_e t;
    case (et)
      ETYPE_MPLS_UC, ETYPE_MPLS_MC: t = NT_MPLS;
      ETYPE_IPV4: t = NT_IPV4;
      ETYPE_IPV6: t = NT_IPV6;
      default: t = NT_NONE;
    endcase
    return t;
  endfunction

  function automatic logic is_ext_proto(logic [7:0] p);
    return (p == PROTO_HOPOPT) || (p == PROTO_ROUTING) || (p == PROTO_FRAGMENT) ||
        (p == PROTO_AH) || (p == PROTO_DSTOPTS);
  endfunction

  // IP protocol number after IPv4, IPv6 or an extension header: next header type.
  function automatic nxt_type_e proto_next(logic [7:0] p);
    nxt_type_e t;
    if (is_ext_proto(p)) begin
      t = NT_EXT;
    end else if (p == PROTO_TCP) begin
      t = NT_TCP;
    end else if (p == PROTO_UDP) begin
      t = NT_UDP;
    end else begin
      t = NT_NONE;
    end
    return t;
  endfunction

  // -----------------------------------------------------------------------------------------
  // Position sets
  // -----------------------------------------------------------------------------------------
  // Offsets base + sz for every header size sz in lo..hi (step), clipped to the window.
  function automatic off_set_t off_add(off_set_t base, int unsigned lo, int unsigned hi,
                                       int unsigned step);
    off_set_t o;
    o = '0;
    for (int unsigned sz = lo; (sz <= hi) && (sz < WIN_B); sz += step) begin
      o |= base << sz;
    end
    return o;
  endfunction

  // Offsets after an IPv6 extension header at base: 8*(n+1) bytes, or (n+2)*4 bytes for AH.
  function automatic off_set_t off_ext(off_set_t base);
    return off_add(base, EXT_HDR_MIN_B, EXT_HDR_MAX_B, EXT_UNIT_B) |
        off_add(base, EXT_HDR_MIN_B, AH_HDR_MAX_B, IP_WORD_B);
  endfunction

  // Window offsets at which the header of stage stg can start, from the header sizes that can
  // precede it: Ethernet 14, VLAN tag 4, MPLS entry 4, IPv4 20..60 in steps of 4, IPv6 40,
  // extension headers as above.
  function automatic off_set_t hdr_offs(int unsigned stg);
    off_set_t eth;
    off_set_t v0;
    off_set_t v1;
    off_set_t m0;
    off_set_t m1;
    off_set_t l3;
    off_set_t e0;
    off_set_t e1;
    off_set_t l4;
    off_set_t o;
    eth = off_set_t'(1);
    v0 = off_add(eth, ETH_HDR_B, ETH_HDR_B, 1);
    v1 = off_add(v0, VLAN_TAG_B, VLAN_TAG_B, 1);
    m0 = off_add(eth, ETH_HDR_B, ETH_HDR_B, 1) | off_add(v0, VLAN_TAG_B, VLAN_TAG_B, 1) |
        off_add(v1, VLAN_TAG_B, VLAN_TAG_B, 1);
    m1 = off_add(m0, MPLS_LSE_B, MPLS_LSE_B, 1);
    l3 = m0 | off_add(m0, MPLS_LSE_B, MPLS_LSE_B, 1) | off_add(m1, MPLS_LSE_B, MPLS_LSE_B, 1);
    e0 = off_add(l3, IPV6_HDR_B, IPV6_HDR_B, 1);
    e1 = off_ext(e0);
    l4 = off_add(l3, IPV4_HDR_MIN_B, IPV4_HDR_MAX_B, IP_WORD_B) | e0 | off_ext(e0) | off_ext(e1);
    case (stg)
      STG_ETH: o = eth;
      STG_VLAN0: o = v0;
      STG_VLAN1: o = v1;
      STG_MPLS0: o = m0;
      STG_MPLS1: o = m1;
      STG_L3: o = l3;
      STG_EXT0: o = e0;
      STG_EXT1: o = e1;
      default: o = l4;
    endcase
    return o;
  endfunction

  // Word positions that byte f of a header with start offsets offs can occupy: a frame starts
  // on any 8-byte lane s, so byte f of a header at h sits at (8*s + h + f) mod core bytes.
  // Bytes past the window are never read.
  function automatic pos_set_t pos_set(cfg_t c, off_set_t offs, int unsigned f);
    int unsigned wb;
    pos_set_t    m;
    pos_set_t    o;
    wb = core_bytes(c);
    m  = '0;
    for (int unsigned h = 0; h + f < WIN_B; h++) begin
      if (offs[h]) m[(h+f)%wb] = 1'b1;
    end
    o = '0;
    for (int unsigned s = 0; s < core_lanes(c); s++) begin
      for (int unsigned p = 0; p < wb; p++) begin
        if (m[p]) o[(p+8*s)%wb] = 1'b1;
      end
    end
    return o;
  endfunction

  // Number of offsets in a set, and the smallest one.
  function automatic int unsigned off_count(off_set_t o);
    int unsigned n;
    n = 0;
    for (int unsigned i = 0; i < WIN_B; i++) n += int'(o[i]);
    return n;
  endfunction

  function automatic int unsigned off_first(off_set_t o);
    int unsigned f;
    f = 0;
    for (int i = int'(WIN_B) - 1; i >= 0; i--) begin
      if (o[i]) f = i;
    end
    return f;
  endfunction

  // Number of positions in a set (documentation and elaboration reports).
  function automatic int unsigned pos_count(pos_set_t p);
    int unsigned n;
    n = 0;
    for (int unsigned i = 0; i < MAX_CORE_B; i++) n += int'(p[i]);
    return n;
  endfunction

  // Offsets lo..hi as a set.
  function automatic off_set_t off_range(int lo, int hi);
    off_set_t o;
    o = '0;
    for (int i = (lo < 0) ? 0 : lo; (i <= hi) && (i < int'(WIN_B)); i++) o[i] = 1'b1;
    return o;
  endfunction

  // 1 when a stage can finish a header with start offsets offs, of which it must have bytes
  // 0..hi, in the word where the header's packet starts (the head packet of that word): the
  // header then starts at position h >= its earliest offset, so its byte hi must fit the word
  // from there. Where it cannot (narrow cores), the stage only ever waits for the head packet,
  // and its finishing branch is left out for that slot (the fields it would gather stay
  // constant there and synthesis removes them from the boundary registers).
  function automatic bit head_done_possible(cfg_t c, off_set_t offs, int unsigned hi);
    return (off_first(offs) + hi) < core_bytes(c);
  endfunction

  // 1 when one word can carry bytes 0..hi of a header with start offsets offs for two packets:
  // the tail packet's last word starts at its frame offset b0 (a multiple of 8, at least 8),
  // holds t >= max(1, 60 - b0) of its bytes, and the head packet starts at lane sh with
  // 8*sh >= t, so the head packet's bytes 0..core bytes - 1 - 8*sh are in the word.
  function automatic bit coll_possible(cfg_t c, off_set_t offs, int unsigned hi);
    int unsigned wb;
    int          tmin;
    int          hmin;
    bit          found;
    wb   = core_bytes(c);
    hmin = int'(WIN_B);
    for (int i = int'(WIN_B) - 1; i >= 0; i--) begin
      if (offs[i]) hmin = i;
    end
    found = 1'b0;
    for (int b0 = 8; b0 <= int'(WIN_B + wb); b0 += 8) begin
      for (int sh = 1; sh < int'(core_lanes(c)); sh++) begin
        tmin = (b0 >= int'(MIN_FRAME)) ? 1 : int'(MIN_FRAME) - b0;
        if ((tmin <= 8 * sh) && (hmin <= int'(wb) - 1 - 8 * sh) && ((offs & off_range(
                b0 - int'(hi), b0 + 8 * sh - 1
            )) != '0)) begin
          found = 1'b1;
        end
      end
    end
    return found;
  endfunction

  // -----------------------------------------------------------------------------------------
  // Carry-save tree of the IPv4 header checksum: each level turns groups of three values into
  // two (full adders), the rest pass; values left after lvl levels, and levels down to two.
  // -----------------------------------------------------------------------------------------
  function automatic int unsigned csa_cnt(int unsigned n0, int unsigned lvl);
    int unsigned n;
    n = n0;
    for (int unsigned i = 0; i < lvl; i++) begin
      if (n > 2) n = 2 * (n / 3) + (n % 3);
    end
    return n;
  endfunction

  function automatic int unsigned csa_levels(int unsigned n0);
    int unsigned l;
    l = 0;
    while (csa_cnt(n0, l) > 2) l++;
    return l;
  endfunction

  // -----------------------------------------------------------------------------------------
  // Segments of the register mask: stages between two registers work in one cycle
  // -----------------------------------------------------------------------------------------
  function automatic int unsigned seg_of(logic [31:0] mask, int unsigned k);
    int unsigned n;
    n = 0;
    for (int unsigned i = 0; i < k; i++) n += int'(mask[i]);
    return n;
  endfunction

  // Stages in the segment of stage k.
  function automatic stg_vec_t seg_same(logic [31:0] mask, int unsigned k);
    stg_vec_t v;
    for (int unsigned i = 0; i < NSTG; i++) v[i] = (seg_of(mask, i) == seg_of(mask, k));
    return v;
  endfunction

  // Stages in the segments after the segment of stage k.
  function automatic stg_vec_t seg_after(logic [31:0] mask, int unsigned k);
    stg_vec_t v;
    for (int unsigned i = 0; i < NSTG; i++) v[i] = (seg_of(mask, i) > seg_of(mask, k));
    return v;
  endfunction

  // Registers on the path of a word from the parser input to the result register, which
  // follows the last stage and is always present.
  function automatic int unsigned pipe_regs(logic [31:0] mask);
    return seg_of(mask, NSTG - 1) + 1;
  endfunction

  // Full-stack parse latency in cycles, first word at the input to the result, words back to
  // back, worst start lane: Ethernet, two tags, two labels, IPv6, two 8-byte extension
  // headers, TCP; the last byte read is the TCP flags byte at frame offset 99.
  function automatic int unsigned full_stack_latency(cfg_t c);
    int unsigned w;
    w = 0;
    for (int unsigned s = 0; s < core_lanes(c); s++) begin
      if ((8 * s + FULL_STACK_HI) / core_bytes(c) > w) w = (8 * s + FULL_STACK_HI) / core_bytes(c);
    end
    return w + pipe_regs(c.PRS_REG_MASK);
  endfunction

  // 1 when the register mask is usable: bits above the last stage clear, and the boundary
  // after the last stage (the result register) set.
  function automatic bit mask_ok(logic [31:0] mask);
    return (mask[31:NSTG] == '0) && mask[NSTG-1];
  endfunction

endpackage : ita_prs_pkg
