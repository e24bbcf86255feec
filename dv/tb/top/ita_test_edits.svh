// ita_test_edits: the editor's edits at the top level, byte for byte against the model (the
// packet editor chapter, "Editor"): bridged frames with egress tag push, pop and rewrite,
// and routed frames with MPLS push (one and two labels), swap and pop, TTL and hop-limit
// decrement and the IPv4 header checksum.
//
// Bridged part: mixed egress tagging (VID_UNTAGGED sent tagged on ports 1 and 3, the tagged
// VLANs untagged on ports 0 and 2), frames from a host of one MAC port to a host of another
// (or a broadcast, flooded): untagged (push of the ingress VID with the frame priority),
// tagged in VID_TAGGED with one or two tags, outer TPID 0x8100 or 0x88A8 (pop of the outer tag
// or kept), priority-tagged with VID 0 (pop, or rewrite to the ingress VID), IPv4, IPv6 or no
// IP header. Routed part: ita_seq_routed with half of the frames labelled (label routes that
// swap, pop or push) and IP routes whose next hops push labels. No back-pressure (tready
// 100%), random ingress gaps.
// Checks: every copy by the scoreboard, byte for byte; counters against the model (drops the
// model cannot time reconciled); no cell leaked at quiescence; reached: outer-tag push, pop,
// rewrite and none on received copies, and routed copies of next hops with each MPLS
// operation (push, swap, pop, none).
// Plusargs: +frames=N (default 800).
class ita_test_edits extends ita_test_base;
  int unsigned frames;
  ita_bridge_setup bs;
  ita_route_setup rs;
  ita_seq_routed sr;
  longint unsigned vop_seen[int unsigned];
  longint unsigned mop_seen[int unsigned];

  function new(ita_cfg_pkg::cfg_t cfg);
    super.new("edits", cfg);
    if (!$value$plusargs("frames=%d", frames)) frames = 800;
  endfunction

  // A bridged frame of one of the tag cases above.
  local function ita_frame bridged(int unsigned src);
    ita_hdr_stack hs;
    ita_frame f;
    int unsigned k;
    int unsigned dst;
    hs = new();
    hs.tag = env.new_id();
    dst = (src + 1 + $urandom_range(env.cfg.nports - 2)) % env.cfg.nports;
    hs.da = ($urandom_range(9) == 0) ? 48'hffff_ffff_ffff : ita_bridge_setup::host_mac(dst, 0);
    hs.sa = ita_bridge_setup::host_mac(src, 0);
    hs.herr = ita_hdr_stack::HERR_NONE;
    k = $urandom_range(3);
    hs.n_vlan = (k == 0) ? 0 : (k == 3) ? 2 : 1;
    hs.outer_s_tag = $urandom_range(1);
    hs.vid0 = 12'(ita_bridge_setup::VID_TAGGED);
    hs.vid1 = 12'($urandom_range(1, 4094));
    hs.pcp0 = 3'($urandom);
    hs.pcp1 = 3'($urandom);
    hs.dei0 = $urandom_range(1);
    hs.n_mpls = 0;
    hs.l3 = ita_hdr_stack::l3_e'($urandom_range(2));
    hs.ipv4_opt_words = 0;
    hs.ipv4_frag = 1'b0;
    hs.n_ext = 0;
    hs.l4 = (hs.l3 == ita_hdr_stack::L3_NONE) ? ita_hdr_stack::L4_NONE : ita_hdr_stack::L4_UDP;
    hs.tcp_doff = 5;
    hs.ttl = 8'd64;
    hs.dscp = 6'($urandom);
    hs.ecn = 2'd0;
    hs.ip4_src = $urandom;
    hs.ip4_dst = $urandom;
    hs.ip6_src_hi = {$urandom, $urandom};
    hs.ip6_src_lo = {$urandom, $urandom};
    hs.ip6_dst_hi = {$urandom, $urandom};
    hs.ip6_dst_lo = {$urandom, $urandom};
    hs.sport = 16'($urandom);
    hs.dport = 16'($urandom);
    hs.l2_type = 16'h88b5;
    hs.build(hs.min_size() + $urandom_range(edge_cfg ? 900 : 300));
    f = hs.to_frame();
    // Priority tag: outer VID 0 (the frame belongs to the port's default VLAN)
    if (hs.n_vlan > 0 && $urandom_range(3) == 0) begin
      f.data[14]   = f.data[14] & 8'hf0;
      f.data[15]   = 8'h00;
      f.stack_name = {f.stack_name, "/prio-tag"};
    end
    f.src_port = src;
    return f;
  endfunction

  local function void count_edits();
    foreach (env.sb.all[i]) begin
      ita_mdl_expect x;
      x = env.sb.all[i];
      foreach (x.copies[j]) begin
        ita_mdl_copy c;
        c = x.copies[j];
        if (c.state != ita_mdl_copy::CS_RECEIVED || c.port == env.cfg.cpu_port) continue;
        if (!vop_seen.exists(c.rw.vlan_op)) vop_seen[c.rw.vlan_op] = 0;
        vop_seen[c.rw.vlan_op]++;
        if (c.rw.routed) begin
          int unsigned m;
          m = env.mdl.tbl.get_nhop(c.rw.nhop).mpls_op;
          if (!mop_seen.exists(m)) mop_seen[m] = 0;
          mop_seen[m]++;
        end
      end
    end
  endfunction

  virtual task body();
    bit ok;
    reset_all(40, 20);
    init();
    bs = new();
    bs.hosts_per_port = 1;
    bs.randomize_tc = 1'b1;
    bs.floods = 1'b1;
    bs.untagged_vlan_tagged = 9'h00a;
    bs.tagged_vlans_untagged = 9'h005;
    bs.apply(env);
    rs = new();
    rs.apply(env);
    sr = new(env, rs);
    sr.mpls_pct = 50;
    sr.no_route_pct = 0;
    sr.ttl_low_pct = 0;
    sr.exc_pct = 0;
    sr.len_max = edge_cfg ? 1000 : 400;
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      env.drv[p].gap_mode  = ita_mac_driver::GAP_RANDOM;
      env.drv[p].idle_max  = 16;
      env.mon[p].ready_pct = 100;
      env.mon[p].pause_en  = 1'b0;
    end
    env.cpu.trap_ready_pct = 100;
    // Lab-min's core carries less than its four ports at line rate: ingress overflow may take
    // frames there (reconciled with the counters); the bytes of every frame that leaves count.
    env.mdl.lossy = 1'b1;
    for (int unsigned i = 0; i < frames; i++) begin
      int unsigned src;
      src = $urandom_range(env.cfg.nports - 1);
      if ($urandom_range(1) == 0) void'(env.send(bridged(src)));
      else void'(env.send(sr.gen_frame(src)));
    end
    env.drain(20000, 64'd3_000_000, ok);
    if (!ok) fail("traffic did not drain");
    check_no_leak();
    env.sb.finish();
    check_counters(1'b0);
    count_edits();
    foreach (vop_seen[k])
      $display(
          "%s: received copies with outer-tag operation %s: %0d",
          name,
          ita_pkg::vlan_op_e'(k),
          vop_seen[k]
      );
    foreach (mop_seen[k])
      $display(
          "%s: received routed copies with MPLS operation %s: %0d",
          name,
          ita_pkg::mpls_op_e'(k),
          mop_seen[k]
      );
    for (int unsigned k = 0; k < 4; k++)
      if (!vop_seen.exists(k)) fail($sformatf("no copy with outer-tag operation %0d received", k));
    for (int unsigned k = 0; k < 4; k++)
      if (!mop_seen.exists(k))
        fail($sformatf("no routed copy with MPLS operation %0d received", k));
  endtask
endclass : ita_test_edits
