// ita_mdl_parser: reference parse of one frame, written from the specification of the header
// parser (the protocol stack of the requirements and of "Design Methodology of Configurable
// High Performance Packet Parser for FPGA", sections III and IV; the header parser chapter,
// "Header rules"; the parse result of "Interfaces between units"), not from the RTL.
//
// An object is one parse: the expected ita_pkg::parse_result_t (r), the care masks of what the
// specification fixes (present_care per presence bit, field_care per field_e), and the headers
// found in order (hdr_bit, hdr_off, hdr_len) for collision and coverage bookkeeping. parse()
// returns only the result; parse_full() the object. compare() checks a result of the design
// against it (meta exactly, every cared field). Offsets count from frame byte 0; the frame
// length is the number of bytes given (the core bus's meta.len).
//
// Rules: Ethernet; outer tag on TPID 0x8100 or 0x88A8, inner tag on 0x8100 (an inner 0x88A8
// ends the chain as an unknown EtherType), a tag after the inner tag sets parse_stop; MPLS on
// 0x8847 / 0x8848, at most two entries (a third sets parse_stop), below the bottom entry the
// first nibble selects IPv4 (4) or IPv6 (6), else the chain ends. IPv4, in this order: version
// (chain ends), IHL below 5 (chain ends), header past the frame (truncated, chain ends), total
// length below 4*IHL or past the frame (length, parsing goes on), header checksum (parsing
// goes on); fragmented on MF or a non-zero offset, and no transport header at a non-zero
// offset. IPv6: version, header past the frame, 40 + payload length past the frame (length,
// parsing goes on). Extension headers 0, 43, 60 ((len + 1) * 8 bytes), 44 (8 bytes, marks the
// frame fragmented; a non-zero offset ends the chain) and 51 ((len + 2) * 4 bytes); a third
// sets parse_stop. TCP (data offset * 4 bytes, below 5 counts as 5) and UDP (8 bytes). A
// header is present only when it is complete within the frame and the 256-byte window: one
// that ends past the frame is MAL_TRUNCATED, one that ends past the window sets parse_stop,
// and the chain ends there. The first malformed cause in header order is reported.
// HDR_PAYLOAD: the chain ended without parse_stop and without a malformed mark and the
// payload offset is below 256.
// Not compared, because the specification does not fix them: the presence, offset and fields
// of an IP header with a wrong version or IHL and the fragmented flag then or when the IP
// header is cut; parse_stop, malformed and cause when one header ends past both the frame and
// the window; parse_stop when the payload offset reaches byte 256; field values of headers
// that are not present.
class ita_mdl_parser;
  // Fields of parse_result_t under a care mask, in the order of the corpus file.
  typedef enum int unsigned {
    F_OFF_VLAN0  = 0,
    F_OFF_VLAN1  = 1,
    F_OFF_MPLS0  = 2,
    F_OFF_MPLS1  = 3,
    F_OFF_L3     = 4,
    F_OFF_EXT0   = 5,
    F_OFF_EXT1   = 6,
    F_OFF_L4     = 7,
    F_OFF_PAY    = 8,
    F_STOP       = 9,
    F_MAC_DA     = 10,
    F_MAC_SA     = 11,
    F_ETYPE      = 12,
    F_VLAN0_TCI  = 13,
    F_VLAN1_TCI  = 14,
    F_MPLS0      = 15,
    F_MPLS1      = 16,
    F_IP_SRC     = 17,
    F_IP_DST     = 18,
    F_IP_PROTO   = 19,
    F_TTL        = 20,
    F_DSCP       = 21,
    F_ECN        = 22,
    F_SPORT      = 23,
    F_DPORT      = 24,
    F_TCP_FLAGS  = 25,
    F_MALFORMED  = 26,
    F_MAL_CAUSE  = 27,
    F_FRAGMENTED = 28
  } field_e;
  localparam int unsigned NUM_FIELDS = 29;
  localparam int unsigned WINDOW = ita_cfg_pkg::PARSE_WINDOW_B;
  typedef logic [NUM_FIELDS-1:0] field_mask_t;

  ita_pkg::parse_result_t r;  // expected values (meta is the caller's)
  ita_pkg::hdr_vec_t present_care;  // bit i: presence bit i is compared
  field_mask_t field_care;  // bit j: field j (field_e) is compared
  int unsigned hdr_bit[$];  // headers present, in order: presence bit,
  int unsigned hdr_off[$];  // ... offset,
  int unsigned hdr_len[$];  // ... and size in bytes

  local int unsigned n;  // frame length

  function new();
    r = '0;
    r.mal_cause = ita_pkg::MAL_NONE;
    present_care = '1;
    field_care = '1;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Entry points
  // ---------------------------------------------------------------------------------------
  static function ita_pkg::parse_result_t parse(const ref byte unsigned d[$]);
    ita_mdl_parser p;
    p = parse_full(d);
    return p.r;
  endfunction

  static function ita_mdl_parser parse_full(const ref byte unsigned d[$]);
    ita_mdl_parser p;
    p = new();
    p.run(d);
    p.finalize();
    return p;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------------------
  static function int unsigned be(const ref byte unsigned d[$], input int unsigned i,
                                  input int unsigned nb);
    int unsigned v;
    v = 0;
    for (int unsigned k = 0; k < nb; k++) v = (v << 8) | ((i + k < d.size()) ? d[i+k] : 0);
    return v;
  endfunction

  static function logic [127:0] be128(const ref byte unsigned d[$], input int unsigned i,
                                      input int unsigned nb);
    logic [127:0] v;
    v = '0;
    for (int unsigned k = 0; k < nb; k++) v = (v << 8) | 128'((i + k < d.size()) ? d[i+k] : 0);
    return v;
  endfunction

  static function bit is_tpid(int unsigned et);
    return et == 'h8100 || et == 'h88a8;
  endfunction

  static function bit is_ext(int unsigned nh);
    return nh == 0 || nh == 43 || nh == 44 || nh == 60 || nh == 51;
  endfunction

  // Ones'-complement sum of an IPv4 header of hl bytes at o: 1 when the checksum is right.
  static function bit ipv4_sum_ok(const ref byte unsigned d[$], input int unsigned o,
                                  input int unsigned hl);
    int unsigned s;
    s = 0;
    for (int unsigned i = 0; i < hl; i += 2) s += be(d, o + i, 2);
    while ((s >> 16) != 0) s = (s & 'hffff) + (s >> 16);
    return s == 'hffff;
  endfunction

  function void dont_care(field_e f);
    field_care[f] = 1'b0;
  endfunction

  function void dont_care_present(int unsigned b);
    present_care[b] = 1'b0;
  endfunction

  function void add(int unsigned b, int unsigned off, int unsigned len);
    r.present[b] = 1'b1;
    hdr_bit.push_back(b);
    hdr_off.push_back(off);
    hdr_len.push_back(len);
    case (b)
      ita_pkg::HDR_VLAN0: r.off.vlan0 = ita_pkg::hdr_off_t'(off);
      ita_pkg::HDR_VLAN1: r.off.vlan1 = ita_pkg::hdr_off_t'(off);
      ita_pkg::HDR_MPLS0: r.off.mpls0 = ita_pkg::hdr_off_t'(off);
      ita_pkg::HDR_MPLS1: r.off.mpls1 = ita_pkg::hdr_off_t'(off);
      ita_pkg::HDR_IPV4, ita_pkg::HDR_IPV6: r.off.l3 = ita_pkg::hdr_off_t'(off);
      ita_pkg::HDR_EXT0: r.off.ext0 = ita_pkg::hdr_off_t'(off);
      ita_pkg::HDR_EXT1: r.off.ext1 = ita_pkg::hdr_off_t'(off);
      ita_pkg::HDR_TCP, ita_pkg::HDR_UDP: r.off.l4 = ita_pkg::hdr_off_t'(off);
      ita_pkg::HDR_PAYLOAD: r.off.payload = ita_pkg::hdr_off_t'(off);
      default: ;
    endcase
  endfunction

  local function void mal(ita_pkg::malformed_e c);
    if (!r.malformed) begin
      r.malformed = 1'b1;
      r.mal_cause = c;
    end
  endfunction

  // The chain ended normally after the header that ends at o.
  local function void chain_end(int unsigned o);
    if (r.malformed || r.parse_stop) return;
    if (o < WINDOW) add(ita_pkg::HDR_PAYLOAD, o, 0);
    else dont_care(F_STOP);
  endfunction

  // A header of sz bytes at o (sz_frame: its size as the frame's bytes give it): 0 when it is
  // complete, else the chain ends here with the rule for a header past the frame, past the
  // window or (not specified) past both.
  local function bit cut(int unsigned o, int unsigned sz_frame, int unsigned sz_window);
    bit pf;
    bit pw;
    pf = (o + sz_frame > n);
    pw = (o + sz_window > WINDOW);
    if (pf && pw) begin
      dont_care(F_STOP);
      if (!r.malformed) begin
        dont_care(F_MALFORMED);
        dont_care(F_MAL_CAUSE);
      end
      return 1;
    end
    if (pf) begin
      mal(ita_pkg::MAL_TRUNCATED);
      return 1;
    end
    if (pw) begin
      r.parse_stop = 1'b1;
      return 1;
    end
    return 0;
  endfunction

  // An IP header whose version or IHL is wrong, or that is cut: what it holds is not fixed.
  local function void l3_unknown(bit present_too);
    if (present_too) begin
      dont_care_present(ita_pkg::HDR_IPV4);
      dont_care_present(ita_pkg::HDR_IPV6);
    end
    dont_care(F_FRAGMENTED);
  endfunction

  // ---------------------------------------------------------------------------------------
  // The parse
  // ---------------------------------------------------------------------------------------
  function void run(const ref byte unsigned d[$]);
    int unsigned et;
    int unsigned o;
    int unsigned ent;
    n = d.size();
    add(ita_pkg::HDR_ETH, 0, 14);
    r.mac_da = 48'(be128(d, 0, 6));
    r.mac_sa = 48'(be128(d, 6, 6));
    et = be(d, 12, 2);
    o = 14;
    if (is_tpid(et)) begin
      add(ita_pkg::HDR_VLAN0, o, 4);
      r.vlan0_tci = 16'(be(d, o, 2));
      et = be(d, o + 2, 2);
      o += 4;
      if (et == 'h8100) begin
        add(ita_pkg::HDR_VLAN1, o, 4);
        r.vlan1_tci = 16'(be(d, o, 2));
        et = be(d, o + 2, 2);
        o += 4;
        if (is_tpid(et)) begin
          // a tag after the inner tag
          r.ethertype  = 16'(et);
          r.parse_stop = 1'b1;
          return;
        end
      end
    end
    r.ethertype = 16'(et);
    if (et == 'h8847 || et == 'h8848) begin
      ent = be(d, o, 4);
      add(ita_pkg::HDR_MPLS0, o, 4);
      r.mpls0 = ent;
      o += 4;
      if (ent[8] == 1'b0) begin
        ent = be(d, o, 4);
        add(ita_pkg::HDR_MPLS1, o, 4);
        r.mpls1 = ent;
        o += 4;
        if (ent[8] == 1'b0) begin
          // a third label entry
          r.parse_stop = 1'b1;
          return;
        end
      end
      if (d[o] >> 4 == 4) run_ipv4(d, o);
      else if (d[o] >> 4 == 6) run_ipv6(d, o);
      else chain_end(o);
      return;
    end
    if (et == 'h0800) run_ipv4(d, o);
    else if (et == 'h86dd) run_ipv6(d, o);
    else chain_end(o);
  endfunction

  local function void run_ipv4(const ref byte unsigned d[$], input int unsigned o);
    int unsigned hl;
    int unsigned tl;
    int unsigned ff;
    if (d[o] >> 4 != 4) begin
      mal(ita_pkg::MAL_VERSION);
      l3_unknown(1);
      return;
    end
    if ((d[o] & 15) < 5) begin
      mal(ita_pkg::MAL_IHL);
      l3_unknown(1);
      return;
    end
    hl = 4 * (d[o] & 15);
    if (cut(o, hl, hl)) begin
      l3_unknown(0);
      return;
    end
    add(ita_pkg::HDR_IPV4, o, hl);
    r.dscp = 6'(d[o+1] >> 2);
    r.ecn = 2'(d[o+1]);
    r.ttl = d[o+8];
    r.ip_proto = d[o+9];
    r.ip_src = be128(d, o + 12, 4);
    r.ip_dst = be128(d, o + 16, 4);
    tl = be(d, o + 2, 2);
    if (tl < hl || o + tl > n) mal(ita_pkg::MAL_LENGTH);
    if (!ipv4_sum_ok(d, o, hl)) mal(ita_pkg::MAL_CHECKSUM);
    ff = be(d, o + 6, 2);
    r.fragmented = (ff[13] == 1'b1) || (ff[12:0] != 0);
    if (ff[12:0] != 0) begin
      chain_end(o + hl);
      return;
    end
    run_l4(d, o + hl, d[o+9]);
  endfunction

  local function void run_ipv6(const ref byte unsigned d[$], input int unsigned o);
    int unsigned tc;
    int unsigned nh;
    int unsigned x;
    int unsigned cnt;
    if (d[o] >> 4 != 6) begin
      mal(ita_pkg::MAL_VERSION);
      l3_unknown(1);
      return;
    end
    if (cut(o, 40, 40)) begin
      l3_unknown(0);
      return;
    end
    add(ita_pkg::HDR_IPV6, o, 40);
    tc = ((d[o] & 15) << 4) | (d[o+1] >> 4);
    r.dscp = 6'(tc >> 2);
    r.ecn = 2'(tc);
    r.ttl = d[o+7];
    r.ip_src = be128(d, o + 8, 16);
    r.ip_dst = be128(d, o + 24, 16);
    if (o + 40 + be(d, o + 4, 2) > n) mal(ita_pkg::MAL_LENGTH);
    nh = d[o+6];
    r.ip_proto = 8'(nh);
    x = o + 40;
    cnt = 0;
    while (is_ext(
        nh
    )) begin
      int unsigned sz_f;
      int unsigned sz_w;
      int unsigned this_nh;
      if (cnt == 2) begin
        // a third extension header
        r.parse_stop = 1'b1;
        return;
      end
      // The size as the frame gives it, and as far as the window shows it (a length byte at
      // or past byte 256 cannot be read: the header ends past the window in any case).
      if (nh == 44) sz_f = 8;
      else if (x + 1 < n) sz_f = (nh == 51) ? (d[x+1] + 2) * 4 : (d[x+1] + 1) * 8;
      else sz_f = 8;
      sz_w = (nh == 44 || x + 1 < WINDOW) ? sz_f : 8;
      if (cut(x, sz_f, sz_w)) return;
      add(ita_pkg::HDR_EXT0 + cnt, x, sz_f);
      this_nh = nh;
      nh = d[x];
      r.ip_proto = 8'(nh);
      if (this_nh == 44) begin
        r.fragmented = 1'b1;
        if ((be(d, x + 2, 2) >> 3) != 0) begin
          chain_end(x + 8);
          return;
        end
      end
      x += sz_f;
      cnt++;
    end
    run_l4(d, x, nh);
  endfunction

  local function void run_l4(const ref byte unsigned d[$], input int unsigned y,
                             input int unsigned proto);
    int unsigned sz_f;
    int unsigned sz_w;
    if (proto != 6 && proto != 17) begin
      chain_end(y);
      return;
    end
    if (proto == 17) begin
      sz_f = 8;
      sz_w = 8;
    end else begin
      sz_f = (y + 12 < n && d[y+12] >> 4 > 5) ? 4 * (d[y+12] >> 4) : 20;
      sz_w = (y + 12 < WINDOW) ? sz_f : 20;
    end
    if (cut(y, sz_f, sz_w)) return;
    add((proto == 6) ? ita_pkg::HDR_TCP : ita_pkg::HDR_UDP, y, sz_f);
    r.l4_sport = 16'(be(d, y, 2));
    r.l4_dport = 16'(be(d, y + 2, 2));
    if (proto == 6) r.tcp_flags = d[y+13];
    chain_end(y + sz_f);
  endfunction

  // Fields of a header are compared only where that header is expected and compared.
  function void finalize();
    hdr_check(ita_pkg::HDR_VLAN0, ita_pkg::HDR_VLAN0, F_OFF_VLAN0, F_VLAN0_TCI);
    hdr_check(ita_pkg::HDR_VLAN1, ita_pkg::HDR_VLAN1, F_OFF_VLAN1, F_VLAN1_TCI);
    hdr_check(ita_pkg::HDR_MPLS0, ita_pkg::HDR_MPLS0, F_OFF_MPLS0, F_MPLS0);
    hdr_check(ita_pkg::HDR_MPLS1, ita_pkg::HDR_MPLS1, F_OFF_MPLS1, F_MPLS1);
    hdr_check(ita_pkg::HDR_IPV4, ita_pkg::HDR_IPV6, F_OFF_L3, F_OFF_L3);
    hdr_check(ita_pkg::HDR_EXT0, ita_pkg::HDR_EXT0, F_OFF_EXT0, F_OFF_EXT0);
    hdr_check(ita_pkg::HDR_EXT1, ita_pkg::HDR_EXT1, F_OFF_EXT1, F_OFF_EXT1);
    hdr_check(ita_pkg::HDR_TCP, ita_pkg::HDR_UDP, F_OFF_L4, F_OFF_L4);
    hdr_check(ita_pkg::HDR_PAYLOAD, ita_pkg::HDR_PAYLOAD, F_OFF_PAY, F_OFF_PAY);
    if (!l3_sure()) begin
      dont_care(F_IP_SRC);
      dont_care(F_IP_DST);
      dont_care(F_IP_PROTO);
      dont_care(F_TTL);
      dont_care(F_DSCP);
      dont_care(F_ECN);
    end
    if (!(r.present[ita_pkg::HDR_TCP] && present_care[ita_pkg::HDR_TCP])) dont_care(F_TCP_FLAGS);
    if (!((r.present[ita_pkg::HDR_TCP] || r.present[ita_pkg::HDR_UDP]) &&
          present_care[ita_pkg::HDR_TCP] && present_care[ita_pkg::HDR_UDP])) begin
      dont_care(F_SPORT);
      dont_care(F_DPORT);
    end
  endfunction

  local function bit l3_sure();
    return (r.present[ita_pkg::HDR_IPV4] || r.present[ita_pkg::HDR_IPV6]) &&
        present_care[ita_pkg::HDR_IPV4] && present_care[ita_pkg::HDR_IPV6];
  endfunction

  local function void hdr_check(int unsigned b0, int unsigned b1, field_e f0, field_e f1);
    bit here;
    bit cared;
    here  = r.present[b0] || r.present[b1];
    cared = present_care[b0] && present_care[b1];
    if (!(here && cared)) begin
      dont_care(f0);
      dont_care(f1);
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Comparison
  // ---------------------------------------------------------------------------------------
  // Compare a parse result with this expectation (meta included); msg lists every difference.
  function bit compare(ita_pkg::parse_result_t g, output string msg);
    msg = "";
    if (g.meta !== r.meta) msg = {msg, $sformatf(" meta=%h/exp %h", g.meta, r.meta)};
    if ((((g.present ^ r.present) & present_care) != '0) || $isunknown(g.present))
      msg = {
        msg, $sformatf(" present=%03h/exp %03h(care %03h)", g.present, r.present, present_care)
      };
    chk(msg, F_OFF_VLAN0, "off.vlan0", 128'(g.off.vlan0), 128'(r.off.vlan0));
    chk(msg, F_OFF_VLAN1, "off.vlan1", 128'(g.off.vlan1), 128'(r.off.vlan1));
    chk(msg, F_OFF_MPLS0, "off.mpls0", 128'(g.off.mpls0), 128'(r.off.mpls0));
    chk(msg, F_OFF_MPLS1, "off.mpls1", 128'(g.off.mpls1), 128'(r.off.mpls1));
    chk(msg, F_OFF_L3, "off.l3", 128'(g.off.l3), 128'(r.off.l3));
    chk(msg, F_OFF_EXT0, "off.ext0", 128'(g.off.ext0), 128'(r.off.ext0));
    chk(msg, F_OFF_EXT1, "off.ext1", 128'(g.off.ext1), 128'(r.off.ext1));
    chk(msg, F_OFF_L4, "off.l4", 128'(g.off.l4), 128'(r.off.l4));
    chk(msg, F_OFF_PAY, "off.payload", 128'(g.off.payload), 128'(r.off.payload));
    chk(msg, F_STOP, "parse_stop", 128'(g.parse_stop), 128'(r.parse_stop));
    chk(msg, F_MAC_DA, "mac_da", 128'(g.mac_da), 128'(r.mac_da));
    chk(msg, F_MAC_SA, "mac_sa", 128'(g.mac_sa), 128'(r.mac_sa));
    chk(msg, F_ETYPE, "ethertype", 128'(g.ethertype), 128'(r.ethertype));
    chk(msg, F_VLAN0_TCI, "vlan0_tci", 128'(g.vlan0_tci), 128'(r.vlan0_tci));
    chk(msg, F_VLAN1_TCI, "vlan1_tci", 128'(g.vlan1_tci), 128'(r.vlan1_tci));
    chk(msg, F_MPLS0, "mpls0", 128'(g.mpls0), 128'(r.mpls0));
    chk(msg, F_MPLS1, "mpls1", 128'(g.mpls1), 128'(r.mpls1));
    chk(msg, F_IP_SRC, "ip_src", g.ip_src, r.ip_src);
    chk(msg, F_IP_DST, "ip_dst", g.ip_dst, r.ip_dst);
    chk(msg, F_IP_PROTO, "ip_proto", 128'(g.ip_proto), 128'(r.ip_proto));
    chk(msg, F_TTL, "ttl", 128'(g.ttl), 128'(r.ttl));
    chk(msg, F_DSCP, "dscp", 128'(g.dscp), 128'(r.dscp));
    chk(msg, F_ECN, "ecn", 128'(g.ecn), 128'(r.ecn));
    chk(msg, F_SPORT, "l4_sport", 128'(g.l4_sport), 128'(r.l4_sport));
    chk(msg, F_DPORT, "l4_dport", 128'(g.l4_dport), 128'(r.l4_dport));
    chk(msg, F_TCP_FLAGS, "tcp_flags", 128'(g.tcp_flags), 128'(r.tcp_flags));
    chk(msg, F_MALFORMED, "malformed", 128'(g.malformed), 128'(r.malformed));
    chk(msg, F_MAL_CAUSE, "mal_cause", 128'(g.mal_cause), 128'(r.mal_cause));
    chk(msg, F_FRAGMENTED, "fragmented", 128'(g.fragmented), 128'(r.fragmented));
    return msg == "";
  endfunction

  local function void chk(inout string msg, input field_e f, input string name,
                          input logic [127:0] g, input logic [127:0] e);
    if (field_care[f] && (g !== e)) msg = {msg, $sformatf(" %s=%0h/exp %0h", name, g, e)};
  endfunction

  // Compare two expectations (this model against a corpus record): the values where both
  // compare, and the care masks themselves.
  function bit agrees(ita_mdl_parser o, output string msg);
    ita_mdl_parser both;
    string m;
    both = new();
    both.r = r;
    both.r.meta = o.r.meta;
    both.present_care = present_care & o.present_care;
    both.field_care = field_care & o.field_care;
    void'(both.compare(o.r, m));
    msg = m;
    if (present_care != o.present_care || field_care != o.field_care) begin
      msg = {
        msg,
        $sformatf(
            " care masks %03h/%08h, other %03h/%08h",
            present_care,
            field_care,
            o.present_care,
            o.field_care
        )
      };
    end
    return msg == "";
  endfunction

  function string sprint();
    string s;
    s = $sformatf(
        "present=%03h off=%h stop=%0d da=%h sa=%h et=%h tci=%h/%h mpls=%h/%h",
        r.present,
        r.off,
        r.parse_stop,
        r.mac_da,
        r.mac_sa,
        r.ethertype,
        r.vlan0_tci,
        r.vlan1_tci,
        r.mpls0,
        r.mpls1
    );
    s = {
      s,
      $sformatf(
          " src=%h dst=%h proto=%h ttl=%h dscp=%h ecn=%h ports=%h/%h flags=%h",
          r.ip_src,
          r.ip_dst,
          r.ip_proto,
          r.ttl,
          r.dscp,
          r.ecn,
          r.l4_sport,
          r.l4_dport,
          r.tcp_flags
      )
    };
    s = {
      s,
      $sformatf(
          " mal=%0d/%0d frag=%0d care=%03h/%08h",
          r.malformed,
          r.mal_cause,
          r.fragmented,
          present_care,
          field_care
      )
    };
    return s;
  endfunction

  // One line for messages: presence and the main offsets.
  static function string describe(ita_pkg::parse_result_t p);
    return $sformatf(
        "present %03x l3 %0d l4 %0d pay %0d mal %0d/%0d frag %0d stop %0d",
        p.present,
        p.off.l3,
        p.off.l4,
        p.off.payload,
        p.malformed,
        p.mal_cause,
        p.fragmented,
        p.parse_stop
    );
  endfunction
endclass : ita_mdl_parser
