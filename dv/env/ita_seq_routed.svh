// ita_seq_routed: random routed frames for the routing tests: frames to the router MAC from a
// host of a MAC port, untagged (VID_UNTAGGED, routing enabled by ita_route_setup) or tagged
// in VID_ROUTED (one or two tags), carrying IPv4 (most), IPv6 or an MPLS label stack (one or
// two labels, the bottom one over IPv4, IPv6 or no IP header), with TCP, UDP or no L4 header.
// Destinations from the route setup's sets: inside a route (a random host of it) or, with
// no_route_pct, outside every IPv4 route or an unknown label. TTL (hop limit, label TTL)
// mostly 64, ttl_low_pct per cent 0 or 1, some 2 and 255; IPv4 options and fragments
// (exc_pct per cent each, IP exceptions). Sizes from the smallest the stack allows to
// len_max. The frame id is the tag of the frame's last four bytes.
class ita_seq_routed;
  ita_env env;
  ita_route_setup rs;
  int unsigned v6_pct;
  int unsigned mpls_pct;
  int unsigned no_route_pct;
  int unsigned ttl_low_pct;
  int unsigned exc_pct;
  int unsigned len_max;

  function new(ita_env e, ita_route_setup r);
    env          = e;
    rs           = r;
    v6_pct       = 25;
    mpls_pct     = 15;
    no_route_pct = 8;
    ttl_low_pct  = 8;
    exc_pct      = 4;
    len_max      = 600;
  endfunction

  function ita_frame gen_frame(int unsigned src);
    ita_hdr_stack hs;
    ita_frame f;
    int unsigned k;
    int unsigned len;
    hs = new();
    hs.tag = env.new_id();
    hs.da = ita_bridge_setup::ROUTER_MAC;
    hs.sa = ita_bridge_setup::host_mac(src, 0);
    hs.herr = ita_hdr_stack::HERR_NONE;
    hs.outer_s_tag = $urandom_range(1);
    k = $urandom_range(2);
    hs.n_vlan = (k == 0) ? 0 : k;
    hs.vid0 = (k == 0) ? 12'(ita_bridge_setup::VID_UNTAGGED) : 12'(ita_bridge_setup::VID_ROUTED);
    hs.vid1 = 12'($urandom_range(1, 4094));
    hs.pcp0 = 3'($urandom);
    hs.pcp1 = 3'($urandom);
    hs.dei0 = 1'b0;
    hs.n_mpls = 0;
    hs.l3 = ita_hdr_stack::L3_IPV4;
    if ($urandom_range(99) < v6_pct) hs.l3 = ita_hdr_stack::L3_IPV6;
    if ($urandom_range(99) < mpls_pct) begin
      hs.n_mpls   = 1 + $urandom_range(1);
      hs.label0   = rs.label($urandom_range(99) < no_route_pct);
      hs.label1   = 20'($urandom_range(16, 1000));
      hs.mpls_tc  = 3'($urandom);
      hs.mpls_ttl = 8'(($urandom_range(99) < ttl_low_pct) ? $urandom_range(1) : 64);
      if ($urandom_range(5) == 0) hs.l3 = ita_hdr_stack::L3_NONE;
    end
    hs.ipv4_opt_words = (hs.l3 == ita_hdr_stack::L3_IPV4 && $urandom_range(99) < exc_pct) ?
        1 + $urandom_range(2) : 0;
    hs.ipv4_frag = (hs.l3 == ita_hdr_stack::L3_IPV4 && $urandom_range(99) < exc_pct);
    hs.frag_later = 1'b0;
    hs.n_ext = 0;
    hs.l4 = (hs.l3 == ita_hdr_stack::L3_NONE) ? ita_hdr_stack::L4_NONE :
        ita_hdr_stack::l4_e'($urandom_range(2));
    hs.tcp_doff = 5;
    hs.dscp = 6'($urandom);
    hs.ecn = 2'($urandom);
    k = $urandom_range(99);
    hs.ttl = (k < ttl_low_pct) ? 8'($urandom_range(1)) : (k < ttl_low_pct + 4) ?
        8'd2 : (k < ttl_low_pct + 8) ? 8'd255 : 8'd64;
    hs.ip4_src = {8'd10, 8'd9, 8'(src), 8'($urandom)};
    hs.ip4_dst = rs.v4_dst(env, $urandom_range(99) < no_route_pct);
    hs.ip6_src_hi = 64'h2001_0db8_ffff_0000 | 64'(src);
    hs.ip6_src_lo = {$urandom, $urandom};
    hs.ip6_dst_hi = rs.v6_dst(env);
    hs.ip6_dst_lo = {$urandom, $urandom};
    hs.sport = 16'($urandom);
    hs.dport = 16'($urandom);
    hs.tcp_flags = 8'h10;
    hs.other_proto = 8'd47;
    hs.l2_type = 16'h88b5;
    len = hs.min_size();
    if (len_max > len) len = len + $urandom_range(len_max - len);
    hs.build(len);
    f = hs.to_frame();
    f.src_port = src;
    return f;
  endfunction
endclass : ita_seq_routed
