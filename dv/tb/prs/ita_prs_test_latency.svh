// ita_prs_test_latency: full-stack parse latency (Ethernet, two VLAN tags, two MPLS labels,
// IPv6 with two 8-byte extension headers, TCP: the architecture's measurement point) at every
// start lane, one frame at a time on an idle parser with the output ready and credits
// available. The figure is the cycle of the result minus the cycle at which the frame's first
// word was taken. Target (requirements, Edge-switch): at most 10 cycles at every lane; on
// Lab-min the figure is printed only.
class ita_prs_test_latency extends ita_prs_test_base;
  int unsigned max_lat = 10;

  function new(ita_prs_env env, int unsigned nports);
    super.new("latency", env, 0, nports);
  endfunction

  // The full stack, header fields random, built without the solver.
  function ita_frame full_stack(int unsigned len);
    ita_hdr_stack s;
    s = new();
    s.n_vlan = 2;
    s.outer_s_tag = 1'($urandom);
    s.vid0 = 12'($urandom_range(1, 4094));
    s.vid1 = 12'($urandom_range(1, 4094));
    s.n_mpls = 2;
    s.label0 = 20'($urandom);
    s.label1 = 20'($urandom);
    s.l3 = ita_hdr_stack::L3_IPV6;
    s.n_ext = 2;
    s.ext_type0 = ($urandom_range(0, 1) == 1) ? 8'd0 : 8'd60;
    s.ext_type1 = ($urandom_range(0, 1) == 1) ? 8'd43 : 8'd60;
    s.ext_units0 = 0;
    s.ext_units1 = 0;
    s.l4 = ita_hdr_stack::L4_TCP;
    s.tcp_doff = 5;
    s.ttl = 8'($urandom);
    s.ip6_src_hi = {$urandom, $urandom};
    s.ip6_dst_lo = {$urandom, $urandom};
    s.sport = 16'($urandom);
    s.dport = 16'($urandom);
    s.tcp_flags = 8'($urandom);
    s.tag = next_id;
    s.build(len);
    return make_frame(s.bytes, "full stack");
  endfunction

  virtual task body();
    int unsigned worst = 0;
    int unsigned best = 1000;
    string note;
    env.drv.place = ita_core_bus_drv::PLACE_FIXED;
    for (int unsigned lane = 0; lane < env.lanes; lane++) begin
      for (int unsigned k = 0; k < 4; k++) begin
        ita_frame q[$];
        ita_frame f;
        int unsigned n_before;
        int unsigned lat;
        f = full_stack((k == 0) ? 104 : $urandom_range(104, 300));
        require(f.exp.r.present == 12'hbdf && f.exp.r.malformed == 0 && f.exp.r.off.l4 == 86,
                $sformatf("not the full stack: %03h", f.exp.r.present));
        q.push_back(f);
        env.drv.fix_lane = lane;
        n_before = env.sb.lat.size();
        env.drv.run(q);
        env.drain(200);
        if (env.sb.lat.size() != n_before + 1) begin
          env.sb.error("latency: no result");
          continue;
        end
        lat = int'(env.sb.lat[n_before]);
        if (k == 0) begin
          $display("parse latency full stack: %0d cycles (start lane %0d, %0d bytes)", lat, lane,
                   f.len());
        end
        if (lat > worst) worst = lat;
        if (lat < best) best = lat;
        if (env.is_edge && lat > max_lat) begin
          env.sb.error($sformatf(
                       "parse latency %0d cycles at start lane %0d, target %0d", lat, lane, max_lat
                       ));
        end
        repeat (20) @(posedge env.vin.clk);
      end
    end
    note = env.is_edge ? "target at most 10" : "Lab-min: no target, printed only";
    $display("parse latency full stack: %0d to %0d cycles over all start lanes (%s)", best, worst,
             note);
  endtask
endclass : ita_prs_test_latency
