// ita_prs_test_collide: short frames (the smallest size of each random stack, half of them
// ending right after their last header, at least 60 bytes) packed back to back, so that one
// word often carries the same header type of two frames, while the output is back-pressured
// in bursts and the result hold is raised at random. Edge-switch must show collisions under
// back-pressure; a 128-bit word cannot carry bytes of one header type for two frames, so the
// Lab-min run shows none (and none is expected).
class ita_prs_test_collide extends ita_prs_test_base;
  function new(ita_prs_env env, int unsigned n_frames, int unsigned nports);
    super.new("collide", env, n_frames, nports);
  endfunction

  // A frame of Ethernet, IPv6 and one 8-byte extension header (destination options, no
  // transport header), ending right after it (62 bytes), or with TCP behind it: at start
  // lane 1 the first one's extension header reaches into the next word, where the second one,
  // packed right after it, has its extension header in the same word (a collision of the
  // first extension stage on Edge-switch).
  function ita_frame ext_frame(bit bare);
    ita_hdr_stack s;
    s = new();
    s.tag = next_id;
    s.n_vlan = 0;
    s.n_mpls = 0;
    s.l3 = ita_hdr_stack::L3_IPV6;
    s.n_ext = 1;
    s.ext_type0 = 8'd60;
    s.ext_units0 = 0;
    s.l4 = bare ? ita_hdr_stack::L4_NONE : ita_hdr_stack::L4_TCP;
    s.other_proto = 8'd59;
    s.ttl = 8'($urandom);
    s.ip6_src_lo = {$urandom, $urandom};
    s.sport = 16'($urandom);
    s.build(bare ? 66 : $urandom_range(86, 120));
    if (bare) s.trim(62);
    return make_frame(s.bytes, bare ? "eth+ipv6+ext (62 bytes)" : s.name());
  endfunction

  virtual task body();
    ita_frame q[$];
    for (int unsigned i = 0; i < n_frames; i++) begin
      q.push_back(random_frame(1, 0, 4, 4, 2048, 50));
      if (env.is_edge && i % 40 == 0) begin
        ita_frame a;
        a = ext_frame(1);
        env.drv.pin_lane[a.id] = 1;
        q.push_back(a);
        q.push_back(ext_frame(0));
      end
    end
    env.drv.place = ita_core_bus_drv::PLACE_PACKED;
    env.drv.idle_pct = 0;
    env.rdy_pct = 50;
    env.stall_max = 8;
    env.credit_dmin = 1;
    env.credit_dmax = 4;
    env.hold_pct = 3;
    env.hold_max = 2;
    env.drv.run(q);
  endtask
endclass : ita_prs_test_collide
