// ita_test_idle_latency: idle-switch latency (the specification, "Measurement points"): from
// the last word of a frame at the parser input to the first word of it written into the
// egress FIFO, measured with the probes of ita_tb_probe, one frame in the switch at a time,
// for 64-byte and 1500-byte frames, over every ingress port and several start lanes.
// Prints "MEASURE idle_latency_64B = N cycles" and "MEASURE idle_latency_1500B = N cycles"
// (the largest of the samples) and asserts at most 40 cycles, the budget of the specification
// ("Latency budget at 625 MHz"), in both configurations (the requirements state the target
// for the Edge-switch; the budget is the architecture's for every configuration).
// Then the same for routed, edited frames (Ethernet / IPv4 / UDP to the router MAC, routed by
// a /24 to a next hop of the destination port that rewrites the MAC addresses, pushes the
// egress tag and decrements the TTL, with the IPv4 checksum update):
// "MEASURE idle_latency_routed_64B" and "MEASURE idle_latency_routed_1500B", at most 40
// cycles likewise (the specification's "Measurement points": bridged and routed with edits).
// Plusargs: +samples=N frames per size (default 16).
class ita_test_idle_latency extends ita_test_base;
  localparam int unsigned TARGET = 40;
  int unsigned samples;
  ita_bridge_setup bs;

  function new(ita_cfg_pkg::cfg_t cfg);
    super.new("idle_latency", cfg);
    if (!$value$plusargs("samples=%d", samples)) samples = 16;
  endfunction

  // A routed frame from src to the router MAC for 10.2.dst.x (routes and next hops of body()).
  local function ita_frame routed_frame(int unsigned id, int unsigned src, int unsigned dst,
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
    hs.ip4_dst = {8'd10, 8'd2, 8'(dst), 8'($urandom)};
    hs.sport = 16'($urandom);
    hs.dport = 16'($urandom);
    hs.da = ita_bridge_setup::ROUTER_MAC;
    hs.sa = ita_bridge_setup::host_mac(src, 0);
    hs.tag = id;
    hs.build(len);
    f = hs.to_frame();
    f.src_port = src;
    return f;
  endfunction

  local task sample_size(int unsigned len, bit routed = 1'b0);
    longint unsigned worst;
    longint unsigned best;
    worst = 0;
    best  = '1;
    for (int unsigned i = 0; i < samples; i++) begin
      ita_frame f;
      int unsigned src;
      int unsigned dst;
      longint unsigned t0;
      longint unsigned rx0;
      longint unsigned lat;
      src = i % env.cfg.nports;
      dst = (src + 1 + (i / env.cfg.nports) % (env.cfg.nports - 1)) % env.cfg.nports;
      f = routed ? routed_frame(env.new_id(), src, dst, len) :
          ita_seq_fixed::udp_frame(env.new_id(), src, dst, len);
      env.core_mon.arm_ef();
      rx0 = env.sb.received;
      void'(env.send(f));
      t0 = env.crif.core_cycle;
      while (env.sb.received == rx0 && env.crif.core_cycle - t0 < 100000)
      @(posedge env.crif.core_clk);
      repeat (50) @(posedge env.crif.core_clk);
      if (env.sb.received == rx0) begin
        fail($sformatf("%0d-byte frame %0d to port %0d not delivered", len, i, dst));
        continue;
      end
      if (!env.core_mon.last_of.exists(f.tag()) || !env.core_mon.ef_first.exists(dst)) begin
        fail($sformatf("%0d-byte frame %0d: not seen at the parser input or the egress FIFO", len, i
             ));
        continue;
      end
      if (env.core_mon.ef_first[dst] < env.core_mon.last_of[f.tag()]) begin
        fail($sformatf(
             "%0d-byte frame %0d: egress FIFO written before its last word entered the parser",
             len,
             i
             ));
        continue;
      end
      lat = env.core_mon.ef_first[dst] - env.core_mon.last_of[f.tag()];
      if (lat > worst) worst = lat;
      if (lat < best) best = lat;
    end
    if (best > worst) begin
      fail($sformatf("idle latency %0dB: no frame measured", len));
      return;
    end
    $display("idle latency %0dB: largest of %0d frames %0d cycles, smallest %0d", len, samples,
             worst, best);
    if (routed) measure($sformatf("idle_latency_routed_%0dB", len), worst, "cycles");
    else measure($sformatf("idle_latency_%0dB", len), worst, "cycles");
    if (worst > TARGET)
      fail($sformatf("idle latency %0dB: %0d cycles, target %0d", len, worst, TARGET));
  endtask

  virtual task body();
    reset_all(40, 20);
    init();
    bs = new();
    bs.hosts_per_port = 1;
    bs.randomize_tc = 1'b0;
    bs.apply(env);
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      env.mon[p].ready_pct = 100;
      env.mon[p].pause_en  = 1'b0;
      env.drv[p].gap_mode  = ita_mac_driver::GAP_ZERO;
    end
    env.mdl.lossy = 1'b0;
    sample_size(64);
    sample_size(1500);
    // Routed, edited frames: routing on the untagged VLAN, next hop p + 1 to port p with a
    // pushed egress tag (VID_TAGGED) and new MAC addresses, route 10.2.p.0/24 to it.
    begin
      ita_mdl_tables::vlan_t v;
      ita_route_setup rs;
      bit ok;
      rs = new();
      void'(env.mdl.tbl.get_vlan(ita_bridge_setup::VID_UNTAGGED, v));
      v.route_en = 1'b1;
      env.mdl.tbl.set_vlan(ita_bridge_setup::VID_UNTAGGED, v);
      env.regs.set_rsv_vlan(ita_bridge_setup::VID_UNTAGGED, v);
      for (int unsigned p = 0; p < env.cfg.nports; p++) begin
        ita_mdl_tables::nhop_t n;
        n = env.mdl.tbl.get_nhop(0);
        n.port = p;
        n.action = ita_mdl_tables::NH_FORWARD;
        n.vid = ita_bridge_setup::VID_TAGGED;
        n.untagged = 1'b0;
        n.dmac = {8'h02, 8'h4e, 24'h0, 8'(p)};
        n.smac_router = 1'b1;
        rs.set_nhop(env, p + 1, n);
        env.mdl.tbl.add_route(ita_pkg::LPM_IPV4, {8'd10, 8'd2, 8'(p), 40'd0}, 24, p + 1);
      end
      env.lpm.commit_family(ita_pkg::LPM_IPV4, ok);
      if (!ok) fail("routes do not fit the node pools");
    end
    sample_size(64, 1'b1);
    sample_size(1500, 1'b1);
    env.sb.finish();
    check_counters(1'b1);
  endtask
endclass : ita_test_idle_latency
