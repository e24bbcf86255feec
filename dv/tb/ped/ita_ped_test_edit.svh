// ita_ped_test_edit: random edit combinations against the bench's editor model: every frame a
// random header shape (0 to 2 tags, 0 to 2 labels, IPv4, IPv6 or neither) and a random
// rewrite instruction and next hop, on every port at once (interleaved cells, frames back to
// back: the MACs always ready in the first phase), multicast copies of one buffer each with
// its own instruction, next-hop writes and reads while frames are in flight (to entries no
// frame in flight uses), the CPU port's trap header, and directed frames of the length-change
// extremes: -12 (two tag pops and a label pop, next hop 0 pops) and +16 (two tag pushes and
// two label pushes, next hop 1 pushes two labels). Then a phase with back-pressure and pause.
class ita_ped_test_edit extends ita_ped_test_base;
  function new(ita_ped_env env, int unsigned n_frames);
    super.new("edit", env, n_frames);
    mcast_pct = 20;
    cpu_pct   = 8;
    bad_pct   = 0;
  endfunction

  // Directed frame: shape and instruction given, next hop nh.
  task directed(int unsigned len, int unsigned nt, int unsigned nl, bit v6, vlan_op_e op0,
                vlan_op_e op1, int unsigned nh);
    ita_ped_buf   b;
    ita_ped_frame f;
    int unsigned  ports[$];
    int unsigned  p;
    p = $urandom_range(0, NM - 1);
    do begin
      b = new(next_id, len);
      b.random_shape();
    end while (int'(b.present[HDR_VLAN0]) + int'(b.present[HDR_VLAN1]) != nt ||
               int'(b.present[HDR_MPLS0]) + int'(b.present[HDR_MPLS1]) != nl ||
               b.present[HDR_IPV6] != v6 || !(b.present[HDR_IPV4] || b.present[HDR_IPV6]));
    b.mcast = 0;
    b.copies_left = 1;
    while (!env.bm.place(b)) @(posedge env.vif.clk);
    f = new(next_id++, p, 0, b);
    f.placed();
    f.pkt.rw.routed   = 1'b1;
    f.pkt.rw.nhop     = nhop_t'(nh);
    f.pkt.rw.vlan_op  = op0;
    f.pkt.rw.vlan1_op = op1;
    env.sched.pend[p].push_back(f);
    while (env.sched.pending() >= max_pend) @(posedge env.vif.clk);
  endtask

  task body();
    logic [TA_DATA_W-1:0] d;
    // Next hop 0: pop, no egress VID decision; next hop 1: push two labels.
    d = {$urandom, $urandom, $urandom, $urandom};
    d[41:40] = 2'(MOP_POP);
    d[68] = 1'b0;
    env.ta.preload_d[1] = d;
    d = {$urandom, $urandom, $urandom, $urandom};
    d[41:40] = 2'(MOP_PUSH);
    d[42] = 1'b1;
    d[68] = 1'b0;
    env.ta.preload_d[3] = d;
    env.ta.preload_q.push_back(1);
    env.ta.preload_q.push_back(3);
    while (env.ta.preload_q.size() != 0 || env.ta.t_req >= 0) @(posedge env.vif.clk);
    env.ta.wr_lo = 2;
    env.ta.pct   = 10;
    macs(100, 0);
    env.sched.rsp_pct = 100;
    for (int i = 0; i < 4; i++) begin
      directed($urandom_range(60, 200), 2, 2, i % 2, VOP_POP, VOP_POP, 0);
      directed($urandom_range(60, 200), 0, 0, i % 2, VOP_PUSH, VOP_PUSH, 1);
    end
    directed(60, 2, 2, 0, VOP_POP, VOP_POP, 0);
    directed(CFG.MAX_FRAME_B, 0, 0, 1, VOP_PUSH, VOP_PUSH, 1);
    send_random(n_frames / 2);
    macs(70, 1);
    env.busy_pct = 20;
    env.sched.rsp_pct = 60;
    send_random(n_frames - n_frames / 2);
  endtask

  virtual function void check_goals();
    require(env.sb.n_rx > n_frames / 2 && env.sb.n_edited_rx > n_frames / 4, "edited frames");
    require(env.sb.delta_seen.exists(-12) && env.sb.delta_seen.exists(16),
            "length changes -12 and +16");
    require(env.sb.n_cpu_rx > 0 && env.sb.n_mcast_rx > 0, "trap stream and multicast copies");
    require(env.ta.n_wr_busy > 0 && env.ta.n_rd > 0, "next-hop writes under traffic and reads");
  endfunction
endclass : ita_ped_test_edit
