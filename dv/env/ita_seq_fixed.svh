// ita_seq_fixed: fixed-format frames for the measurements: Ethernet / IPv4 / UDP from a host
// of one port to a host of another (hosts of ita_bridge_setup), of a given length, with
// random addresses, ports and DSCP, and the frame id as its tag. Built without randomize()
// (Verilator's solver manages about 100 calls a second; a line-rate run needs 20,000).
class ita_seq_fixed;
  static function ita_frame udp_frame(int unsigned id, int unsigned src, int unsigned dst,
                                      int unsigned len);
    ita_hdr_stack hs;
    ita_frame f;
    hs = new();
    hs.n_vlan = 0;
    hs.n_mpls = 0;
    hs.l3 = ita_hdr_stack::L3_IPV4;
    hs.ipv4_opt_words = 0;
    hs.ipv4_frag = 1'b0;
    hs.n_ext = 0;
    hs.l4 = ita_hdr_stack::L4_UDP;
    hs.herr = ita_hdr_stack::HERR_NONE;
    hs.dscp = 6'($urandom);
    hs.ecn = 2'd0;
    hs.ttl = 8'd64;
    hs.ip4_src = $urandom;
    hs.ip4_dst = $urandom;
    hs.sport = 16'($urandom);
    hs.dport = 16'($urandom);
    hs.da = ita_bridge_setup::host_mac(dst, 0);
    hs.sa = ita_bridge_setup::host_mac(src, 0);
    hs.tag = id;
    hs.build(len);
    f = hs.to_frame();
    f.src_port = src;
    return f;
  endfunction
endclass : ita_seq_fixed
