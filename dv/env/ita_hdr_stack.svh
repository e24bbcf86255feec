// ita_hdr_stack: constrained-random header stack over the parser's protocol chain (Ethernet,
// VLAN tags, MPLS labels, IPv4 or IPv6 with extension headers, TCP or UDP), and the frame
// built from it. Its expected parse comes from ita_mdl_parser, never from this class.
//
// randomize() chooses only header fields (scalar members); the stack's shape is drawn with
// weights in pre_randomize() (Verilator's solver fixes a dist bucket before it solves), and
// post_randomize() chooses the frame size from the size class, between max(60, headers + 4)
// and max_len, and fills the bytes (no array is randomized: the solver is slow and mishandles
// array sizes). The frame's last four bytes hold the tag that the scoreboard finds it by
// (ita_frame::tag); HERR_TRUNCATE cuts the frame inside its last header, tag included.
// The caller sets da, sa, max_len, tag and the knobs before randomize():
//   want_vlans, want_vid, want_l3, want_v4, want_max, want_min: shape and size wishes;
//   herr: one header fault (not randomized);
//   full_range: IHL 5-15, extension headers up to 256 bytes, TCP data offset 5-15, MPLS
//     multicast EtherType, non-first fragments (IPv4 offset, IPv6 fragment header);
//   beyond_pct: per cent of stacks beyond the parser's limits (a third tag, an inner tag
//     with TPID 0x88A8, a third label, a third or fourth extension header).
// With every knob at its default the stacks stay inside the parser's limits, so a parse finds
// exactly the headers chosen.
class ita_hdr_stack;
  typedef enum int unsigned {
    L3_NONE = 0,
    L3_IPV4 = 1,
    L3_IPV6 = 2
  } l3_e;
  typedef enum int unsigned {
    L4_NONE = 0,
    L4_TCP  = 1,
    L4_UDP  = 2
  } l4_e;
  typedef enum int unsigned {
    HERR_NONE     = 0,
    HERR_CHECKSUM = 1,  // IPv4 header checksum wrong
    HERR_VERSION  = 2,  // IP version nibble does not match the EtherType
    HERR_IHL      = 3,  // IPv4 IHL below 5
    HERR_LENGTH   = 4,  // IP length longer than the frame (full_range: or IPv4 below IHL)
    HERR_TRUNCATE = 5   // the frame ends inside its last header (where 60 bytes allow it)
  } herr_e;
  typedef enum int unsigned {
    SZ_MIN    = 0,  // the smallest size the stack allows
    SZ_SMALL  = 1,  // up to 128 bytes
    SZ_MEDIUM = 2,  // up to 1518 bytes
    SZ_LARGE  = 3,  // up to max_len
    SZ_MAX    = 4   // exactly max_len
  } size_e;

  // Set by the caller
  bit                [47:0] da;
  bit                [47:0] sa;
  int unsigned              max_len;  // largest size to build
  int unsigned              tag;
  // Knobs of the constraints, set by the caller
  int                       want_vlans;  // number of tags, or -1 for any
  int unsigned              want_vid;  // outer VID, or 0 for any
  bit                       want_l3;  // an IP header is required
  bit                       want_v4;  // an IPv4 header is required
  bit                       want_max;  // the size class is SZ_MAX
  bit                       want_min;  // the size class is SZ_MIN
  bit                       full_range;  // every header size and fragment kind
  int unsigned              beyond_pct;  // stacks beyond the parser's limits, per cent
  herr_e                    herr;  // header fault to build (not randomized)

  rand int unsigned         n_vlan;  // 0-2, 3 beyond the limit
  rand bit                  outer_s_tag;  // outer TPID 0x88A8 instead of 0x8100
  bit                       inner_s_tag;  // inner TPID 0x88A8 (beyond the limit)
  rand bit           [11:0] vid0;
  rand bit           [11:0] vid1;
  rand bit           [ 2:0] pcp0;
  rand bit           [ 2:0] pcp1;
  rand bit                  dei0;
  rand int unsigned         n_mpls;  // 0-2, 3 beyond the limit
  bit                       mpls_mc;  // EtherType 0x8848 (full_range)
  rand bit           [19:0] label0;
  rand bit           [19:0] label1;
  rand bit           [ 2:0] mpls_tc;
  rand bit           [ 7:0] mpls_ttl;
  rand l3_e                 l3;
  rand int unsigned         ipv4_opt_words;  // IPv4 options in 32-bit words (IHL - 5)
  rand bit                  ipv4_frag;  // a fragment (MF set; offset 0 unless frag_later)
  bit                       frag_later;  // a non-first fragment (full_range)
  rand int unsigned         n_ext;  // 0-2, 3 or 4 beyond the limit
  rand bit           [ 7:0] ext_type0;
  rand bit           [ 7:0] ext_type1;
  rand bit           [ 7:0] ext_type2;
  rand bit           [ 7:0] ext_type3;
  rand int unsigned         ext_units0;  // length field of a variable extension header
  rand int unsigned         ext_units1;
  rand int unsigned         ext_units2;
  rand int unsigned         ext_units3;
  rand l4_e                 l4;
  rand int unsigned         tcp_doff;  // TCP data offset (5 unless full_range)
  rand bit           [ 5:0] dscp;
  rand bit           [ 1:0] ecn;
  rand bit           [ 7:0] ttl;
  rand bit           [31:0] ip4_src;
  rand bit           [31:0] ip4_dst;
  rand bit           [63:0] ip6_src_hi;
  rand bit           [63:0] ip6_src_lo;
  rand bit           [63:0] ip6_dst_hi;
  rand bit           [63:0] ip6_dst_lo;
  rand bit           [15:0] sport;
  rand bit           [15:0] dport;
  rand bit           [ 7:0] tcp_flags;
  rand bit           [ 7:0] other_proto;  // IP protocol without L4 (L4_NONE)
  rand bit           [15:0] l2_type;  // EtherType of a frame without an L3 header
  rand size_e               size_class;

  // Filled by post_randomize
  byte unsigned             bytes                                                         [$];
  int unsigned              hdr_len;
  int unsigned              l3_off;

  // Weighted choices of the stack shape, made in pre_randomize().
  int unsigned              pk_vlan;
  int unsigned              pk_mpls;
  l3_e                      pk_l3;
  l4_e                      pk_l4;
  int unsigned              pk_opt;
  bit                       pk_frag;
  int unsigned              pk_ext;
  int unsigned              pk_doff;
  int unsigned              pk_units_max;
  size_e                    pk_size;

  local int unsigned        last_hdr;  // offset of the last header built

  constraint c_shape {
    n_vlan == pk_vlan;
    n_mpls == pk_mpls;
    l3 == pk_l3;
    l4 == pk_l4;
    ipv4_opt_words == pk_opt;
    ipv4_frag == pk_frag;
    n_ext == pk_ext;
    tcp_doff == pk_doff;
    size_class == pk_size;
  }
  constraint c_tags {
    vid0 inside {[1 : 4094]};
    vid1 inside {[1 : 4094]};
    (want_vid != 0) -> (vid0 == want_vid);
  }
  constraint c_l3 {
    ext_type0 inside {8'd0, 8'd43, 8'd44, 8'd51, 8'd60};
    ext_type1 inside {8'd43, 8'd44, 8'd51, 8'd60};
    ext_type2 inside {8'd0, 8'd43, 8'd51, 8'd60};
    ext_type3 inside {8'd43, 8'd51, 8'd60};
    ext_units0 inside {[0 : pk_units_max]};
    ext_units1 inside {[0 : pk_units_max]};
    ext_units2 inside {[0 : 2]};
    ext_units3 inside {[0 : 2]};
    ttl inside {[2 : 255]};
    !(other_proto inside {8'd0, 8'd6, 8'd17, 8'd43, 8'd44, 8'd51, 8'd60});
  }
  constraint c_l2_type {
    !(l2_type inside {16'h0800, 16'h86dd, 16'h8100, 16'h88a8, 16'h8847, 16'h8848});
    l2_type >= 16'h0600;
  }

  // Index drawn with the given weights.
  static function int unsigned pick(int unsigned w0, int unsigned w1, int unsigned w2 = 0,
                                    int unsigned w3 = 0, int unsigned w4 = 0);
    int unsigned r;
    r = $urandom_range(w0 + w1 + w2 + w3 + w4 - 1);
    if (r < w0) return 0;
    if (r < w0 + w1) return 1;
    if (r < w0 + w1 + w2) return 2;
    if (r < w0 + w1 + w2 + w3) return 3;
    return 4;
  endfunction

  function void pre_randomize();
    bit beyond;
    pk_vlan = (want_vlans >= 0) ? want_vlans : pick(4, 3, 3);
    pk_mpls = pick(6, 2, 2);
    if (want_v4) pk_l3 = L3_IPV4;
    else if (want_l3) pk_l3 = l3_e'(1 + pick(5, 4));
    else pk_l3 = l3_e'(pick(1, 5, 4));
    pk_l4 = (pk_l3 == L3_NONE) ? L4_NONE : l4_e'(pick(1, 4, 4));
    if (full_range)
      pk_opt = (pk_l3 == L3_IPV4) ? ((pick(1, 1) == 0) ? 0 : $urandom_range(1, 10)) : 0;
    else pk_opt = (pk_l3 == L3_IPV4) ? pick(6, 2, 2) : 0;
    pk_frag = (pk_l3 == L3_IPV4) && (pick(9, 1) == 1);
    pk_ext = (pk_l3 == L3_IPV6) ? pick(1, 1, 1) : 0;
    pk_doff = (full_range && pk_l4 == L4_TCP && pick(3, 2) == 1) ? $urandom_range(6, 15) : 5;
    pk_units_max = (full_range && pick(4, 1) == 1) ? 31 : 2;
    pk_size = want_max ? SZ_MAX : want_min ? SZ_MIN : size_e'(pick(3, 4, 3, 1, 1));
    inner_s_tag = 1'b0;
    mpls_mc = full_range && (pick(3, 1) == 1);
    frag_later = full_range && (pick(3, 1) == 1);
    // Beyond the parser's limits: one of the four kinds.
    beyond = (beyond_pct != 0) && ($urandom_range(99) < beyond_pct);
    if (beyond) begin
      case ($urandom_range(
          3
      ))
        0: pk_vlan = 3;
        1: begin
          pk_vlan = 2;
          inner_s_tag = 1'b1;
        end
        2: pk_mpls = 3;
        default: begin
          pk_l3   = L3_IPV6;
          pk_opt  = 0;
          pk_frag = 1'b0;
          pk_ext  = 3 + pick(3, 1);
          if (pk_l4 == L4_NONE) pk_l4 = L4_TCP;
        end
      endcase
    end
  endfunction

  function new();
    da          = 48'h02_00_00_00_00_01;
    sa          = 48'h02_00_00_00_00_02;
    max_len     = 1518;
    tag         = 0;
    want_vlans  = -1;
    want_vid    = 0;
    want_l3     = 1'b0;
    want_v4     = 1'b0;
    want_max    = 1'b0;
    want_min    = 1'b0;
    full_range  = 1'b0;
    beyond_pct  = 0;
    herr        = HERR_NONE;
    inner_s_tag = 1'b0;
    mpls_mc     = 1'b0;
    frag_later  = 1'b0;
    tcp_doff    = 5;
    other_proto = 8'd47;
    ext_type2   = 8'd60;
    ext_type3   = 8'd60;
  endfunction

  function bit [7:0] ext_type(int unsigned e);
    case (e)
      0: return ext_type0;
      1: return ext_type1;
      2: return ext_type2;
      default: return ext_type3;
    endcase
  endfunction

  function int unsigned ext_units(int unsigned e);
    case (e)
      0: return ext_units0;
      1: return ext_units1;
      2: return ext_units2;
      default: return ext_units3;
    endcase
  endfunction

  // The fields as randomize() would choose them, under the same constraints (c_shape,
  // c_tags, c_l3, c_l2_type; keep the two in step), drawn without the solver: Verilator's
  // randomize() runs an external solver, a few to 100 calls a second, too slow for the
  // thousands of stacks of a unit run. Builds the frame like post_randomize().
  function void fill_urandom();
    bit [7:0] t0[5] = '{8'd0, 8'd43, 8'd44, 8'd51, 8'd60};
    bit [7:0] t1[4] = '{8'd43, 8'd44, 8'd51, 8'd60};
    bit [7:0] t2[4] = '{8'd0, 8'd43, 8'd51, 8'd60};
    bit [7:0] t3[3] = '{8'd43, 8'd51, 8'd60};
    pre_randomize();
    n_vlan = pk_vlan;
    n_mpls = pk_mpls;
    l3 = pk_l3;
    l4 = pk_l4;
    ipv4_opt_words = pk_opt;
    ipv4_frag = pk_frag;
    n_ext = pk_ext;
    tcp_doff = pk_doff;
    size_class = pk_size;
    outer_s_tag = 1'($urandom);
    vid0 = (want_vid != 0) ? 12'(want_vid) : 12'($urandom_range(1, 4094));
    vid1 = 12'($urandom_range(1, 4094));
    pcp0 = 3'($urandom);
    pcp1 = 3'($urandom);
    dei0 = 1'($urandom);
    label0 = 20'($urandom);
    label1 = 20'($urandom);
    mpls_tc = 3'($urandom);
    mpls_ttl = 8'($urandom);
    ext_type0 = t0[$urandom_range(4)];
    ext_type1 = t1[$urandom_range(3)];
    ext_type2 = t2[$urandom_range(3)];
    ext_type3 = t3[$urandom_range(2)];
    ext_units0 = $urandom_range(pk_units_max);
    ext_units1 = $urandom_range(pk_units_max);
    ext_units2 = $urandom_range(2);
    ext_units3 = $urandom_range(2);
    dscp = 6'($urandom);
    ecn = 2'($urandom);
    ttl = 8'($urandom_range(2, 255));
    ip4_src = $urandom;
    ip4_dst = $urandom;
    ip6_src_hi = {$urandom, $urandom};
    ip6_src_lo = {$urandom, $urandom};
    ip6_dst_hi = {$urandom, $urandom};
    ip6_dst_lo = {$urandom, $urandom};
    sport = 16'($urandom);
    dport = 16'($urandom);
    tcp_flags = 8'($urandom);
    do
    other_proto = 8'($urandom);
    while (other_proto inside {8'd0, 8'd6, 8'd17, 8'd43, 8'd44, 8'd51, 8'd60});
    do
    l2_type = 16'($urandom_range(16'h0600, 16'hffff));
    while (l2_type inside {16'h0800, 16'h86dd, 16'h8100, 16'h88a8, 16'h8847, 16'h8848});
    post_randomize();
  endfunction

  // Header bytes of the stack as chosen (without payload).
  function int unsigned stack_len();
    int unsigned n;
    n = 14 + 4 * n_vlan + 4 * n_mpls;
    if (l3 == L3_IPV4) n += 20 + 4 * ipv4_opt_words;
    if (l3 == L3_IPV6) begin
      n += 40;
      for (int unsigned e = 0; e < n_ext; e++) n += ext_len(ext_type(e), ext_units(e));
    end
    if (l4 == L4_TCP) n += 4 * tcp_doff;
    if (l4 == L4_UDP) n += 8;
    return n;
  endfunction

  static function int unsigned ext_len(bit [7:0] t, int unsigned len_units);
    if (t == 8'd44) return 8;
    if (t == 8'd51) return (len_units + 2) * 4 + ((len_units % 2 == 1) ? 4 : 0);
    return (len_units + 1) * 8;
  endfunction

  // Authentication header length field for a header of n bytes: n / 4 - 2.
  static function bit [7:0] ah_len_field(int unsigned n);
    return 8'(n / 4 - 2);
  endfunction

  // Code for coverage: n_vlan, n_mpls, l3, n_ext, l4 (base 3 each; counts above 2 fold to 2).
  function int unsigned stack_code();
    int unsigned v;
    int unsigned m;
    int unsigned x;
    v = (n_vlan > 2) ? 2 : n_vlan;
    m = (n_mpls > 2) ? 2 : n_mpls;
    x = (n_ext > 2) ? 2 : n_ext;
    return v + 3 * (m + 3 * (int'(l3) + 3 * (x + 3 * int'(l4))));
  endfunction

  function string name();
    string s;
    s = "eth";
    repeat (n_vlan) s = {s, "+vlan"};
    repeat (n_mpls) s = {s, "+mpls"};
    if (l3 == L3_IPV4) s = {s, "+ipv4"};
    if (l3 == L3_IPV6) s = {s, "+ipv6"};
    repeat (n_ext) s = {s, "+ext"};
    if (l4 == L4_TCP) s = {s, "+tcp"};
    if (l4 == L4_UDP) s = {s, "+udp"};
    if (herr != HERR_NONE) s = {s, $sformatf("/herr%0d", herr)};
    return s;
  endfunction

  function int unsigned min_size();
    int unsigned n;
    n = stack_len() + 4;
    return (n < 60) ? 60 : n;
  endfunction

  function int unsigned pick_size();
    int unsigned lo;
    int unsigned hi;
    lo = min_size();
    case (size_class)
      SZ_MIN:    return lo;
      SZ_SMALL:  hi = 128;
      SZ_MEDIUM: hi = 1518;
      SZ_LARGE:  hi = max_len;
      default:   return (max_len > lo) ? max_len : lo;
    endcase
    if (hi > max_len) hi = max_len;
    if (hi <= lo) return lo;
    return lo + $urandom_range(hi - lo);
  endfunction

  function void post_randomize();
    build(pick_size());
  endfunction

  local function void put16(int unsigned v);
    bytes.push_back(8'(v >> 8));
    bytes.push_back(8'(v));
  endfunction

  local function void put32(bit [31:0] v);
    put16(v[31:16]);
    put16(v[15:0]);
  endfunction

  local function void put64(bit [63:0] v);
    put32(v[63:32]);
    put32(v[31:0]);
  endfunction

  local function void put_mac(bit [47:0] m);
    for (int i = 5; i >= 0; i--) bytes.push_back(m[8*i+:8]);
  endfunction

  local function void poke16(int unsigned at, int unsigned v);
    bytes[at]   = 8'(v >> 8);
    bytes[at+1] = 8'(v);
  endfunction

  // IPv4 header checksum over the ihl words at l3_off, written (flipped by herr).
  local function void ipv4_sum(int unsigned ihl);
    int unsigned s;
    poke16(l3_off + 10, 0);
    s = 0;
    for (int unsigned i = 0; i < ihl * 4; i += 2) s += {bytes[l3_off+i], bytes[l3_off+i+1]};
    while (s > 32'hffff) s = (s & 32'hffff) + (s >> 16);
    s = ~s & 32'hffff;
    if (herr == HERR_CHECKSUM) s = s ^ 32'h0000_0101;
    poke16(l3_off + 10, s);
  endfunction

  // Builds the frame of len bytes (len >= min_size()).
  function void build(int unsigned len);
    bit [15:0] et_after_tags;
    bit [7:0] ip_proto;
    int unsigned ihl;
    bytes.delete();
    if (len < min_size()) len = min_size();
    // EtherType after the tags
    if (n_mpls > 0) et_after_tags = mpls_mc ? 16'h8848 : 16'h8847;
    else if (l3 == L3_IPV4) et_after_tags = 16'h0800;
    else if (l3 == L3_IPV6) et_after_tags = 16'h86dd;
    else et_after_tags = l2_type;
    put_mac(da);
    put_mac(sa);
    last_hdr = 0;
    for (int unsigned v = 0; v < n_vlan; v++) begin
      last_hdr = bytes.size();
      if (v == 0) put16(outer_s_tag ? 16'h88a8 : 16'h8100);
      else if (v == 1) put16(inner_s_tag ? 16'h88a8 : 16'h8100);
      else put16(16'h8100);
      if (v == 0) put16({pcp0, dei0, vid0});
      else put16({pcp1, 1'b0, (v == 1) ? vid1 : vid0});
    end
    put16(et_after_tags);
    for (int unsigned m = 0; m < n_mpls; m++) begin
      last_hdr = bytes.size();
      put32({(m == 1) ? label1 : label0, mpls_tc, m + 1 == n_mpls, mpls_ttl});
    end
    l3_off = bytes.size();
    if (l4 == L4_TCP) ip_proto = 8'd6;
    else if (l4 == L4_UDP) ip_proto = 8'd17;
    else ip_proto = other_proto;
    if (l3 == L3_IPV4) begin
      int unsigned tlen;
      last_hdr = l3_off;
      ihl = 5 + ipv4_opt_words;
      tlen = len - l3_off;
      if (herr == HERR_LENGTH) begin
        if (full_range && pick(1, 1) == 1) tlen = $urandom_range(ihl * 4 - 1);
        else tlen = tlen + 1 + $urandom_range(64);
      end
      bytes.push_back(
          {
          (herr == HERR_VERSION) ? 4'd6 : 4'd4, (herr == HERR_IHL) ? 4'($urandom_range(4)) : 4'(ihl)
          });
      bytes.push_back({dscp, ecn});
      put16(tlen);
      put16(tag[15:0]);  // identification
      // MF on a fragment (with a non-zero offset for a later one), else DF
      if (!ipv4_frag) put16(16'h4000);
      else put16({3'b001, frag_later ? 13'($urandom_range(1, 8191)) : 13'd0});
      bytes.push_back(ttl);
      bytes.push_back(ip_proto);
      put16(0);
      put32(ip4_src);
      put32(ip4_dst);
      repeat (ipv4_opt_words) put32(32'h0101_0101);  // NOP options
      ipv4_sum(ihl);
    end else if (l3 == L3_IPV6) begin
      int unsigned plen;
      last_hdr = l3_off;
      plen = len - l3_off - 40;
      if (herr == HERR_LENGTH) plen = plen + 1 + $urandom_range(64);
      bytes.push_back({(herr == HERR_VERSION) ? 4'd4 : 4'd6, dscp[5:2]});
      bytes.push_back({dscp[1:0], ecn, 4'h0});
      put16(tag[15:0]);  // flow label, low bits
      put16(plen);
      bytes.push_back((n_ext > 0) ? ext_type0 : ip_proto);
      bytes.push_back(ttl);
      put64(ip6_src_hi);
      put64(ip6_src_lo);
      put64(ip6_dst_hi);
      put64(ip6_dst_lo);
      for (int unsigned e = 0; e < n_ext; e++) begin
        bit [7:0] t;
        bit [7:0] nxt;
        int unsigned n;
        t        = ext_type(e);
        n        = ext_len(t, ext_units(e));
        nxt      = (e + 1 < n_ext) ? ext_type(e + 1) : ip_proto;
        last_hdr = bytes.size();
        bytes.push_back(nxt);
        if (t == 8'd44) begin
          bytes.push_back(8'd0);
          // offset 0 and more fragments (a first fragment), or a later fragment
          if (frag_later) put16({13'($urandom_range(1, 8191)), 3'($urandom_range(1))});
          else put16(16'h0001);
          put32(tag);
        end else if (t == 8'd51) begin
          // Authentication header: length field, then reserved, SPI, sequence, ICV as zeros
          bytes.push_back(ah_len_field(n));
          for (int unsigned i = 2; i < n; i++) bytes.push_back(8'd0);
        end else begin
          // Options header: one PadN option filling the rest of the header
          bytes.push_back(8'(n / 8 - 1));
          bytes.push_back(8'd1);
          bytes.push_back(8'(n - 4));
          for (int unsigned i = 4; i < n; i++) bytes.push_back(8'd0);
        end
      end
    end
    if (l4 == L4_TCP) begin
      last_hdr = bytes.size();
      put16(sport);
      put16(dport);
      put32(tag);  // sequence number
      put32(0);
      bytes.push_back({4'(tcp_doff), 4'h0});
      bytes.push_back(tcp_flags);
      put16(16'hffff);
      put16(0);
      put16(0);
      for (int unsigned i = 5; i < tcp_doff; i++) put32(32'h0101_0101);  // NOP options
    end else if (l4 == L4_UDP) begin
      last_hdr = bytes.size();
      put16(sport);
      put16(dport);
      put16(len - bytes.size() + 4);
      put16(0);
    end
    hdr_len = bytes.size();
    while (bytes.size() < len) bytes.push_back(8'($urandom));
    // After a bottom label without L3, the first payload byte carries version nibble 0.
    if (n_mpls > 0 && l3 == L3_NONE) bytes[hdr_len] = {4'h0, bytes[hdr_len][3:0]};
    bytes[len-4] = tag[31:24];
    bytes[len-3] = tag[23:16];
    bytes[len-2] = tag[15:8];
    bytes[len-1] = tag[7:0];
    if (herr == HERR_TRUNCATE) truncate();
  endfunction

  // The frame ends inside its last header, at 60 bytes or more; the IP lengths follow the
  // cut frame and the checksum is recomputed, so the cut is the only fault. A stack whose
  // headers end within 60 bytes cannot be cut and stays whole.
  local function void truncate();
    int unsigned lo;
    lo = (last_hdr + 1 > 60) ? last_hdr + 1 : 60;
    if (lo >= hdr_len) return;
    trim($urandom_range(lo, hdr_len - 1));
  endfunction

  // Cuts the built frame to n bytes (n below its size); the IP total or payload length follows
  // the cut frame and the IPv4 checksum is recomputed (flipped again for HERR_CHECKSUM). The
  // tag is lost. Used to place headers at the very end of a frame.
  function void trim(int unsigned n);
    while (bytes.size() > n) void'(bytes.pop_back());
    if (l3 == L3_IPV4 && l3_off + 4 * (5 + ipv4_opt_words) <= n && herr != HERR_LENGTH &&
        herr != HERR_IHL && herr != HERR_VERSION) begin
      poke16(l3_off + 2, n - l3_off);
      ipv4_sum(5 + ipv4_opt_words);
    end
    if (l3 == L3_IPV6 && l3_off + 40 <= n && herr != HERR_LENGTH && herr != HERR_VERSION)
      poke16(l3_off + 4, n - l3_off - 40);
  endfunction

  // The frame as an ita_frame (src_port and errors are the caller's).
  function ita_frame to_frame();
    ita_frame f;
    f            = new();
    f.data       = bytes;
    f.id         = tag;
    f.stack_name = name();
    f.stack_code = stack_code();
    return f;
  endfunction
endclass : ita_hdr_stack
