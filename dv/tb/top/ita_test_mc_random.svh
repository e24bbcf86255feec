// ita_test_mc_random: random mixes of unicast, flood, group, mirror and copy-to-CPU traffic
// with back-pressure and pause, against the model: every copy checked per egress port and
// queue, in order, byte for byte.
//
// Setup: the bridging setup with its flood groups (every VLAN member, the ingress port
// excluded) and the group of MAC_GROUP (random member ports, no exclusion, untagged copies);
// mixed egress tagging (VID_UNTAGGED sent tagged on some ports, the tagged VLANs untagged on
// others, so copies are pushed, popped or kept per port); the last MAC port with the ingress
// mirror flag, another with the egress mirror flag, a random mirror port and queue; and
// entries with the flags: MAC_MIR (a port entry with the mirror flag), MAC_CPY (a port entry
// with the copy-to-CPU flag), MAC_GCPY (the group entry with both). Traffic: the bridged mix
// of ita_seq_unicast (unknown unicast, broadcast and multicast flood; group entry; known
// unicast), extra_pct (20) per cent of the frames to the flagged entries; random ingress gaps,
// egress tready 50-100%, pause episodes, trap-stream back-pressure. Phase A with transmit
// disabled on port 1 (the copies to it are dropped there, each counted), phase B with every
// port enabled.
// Checks: the scoreboard (per egress port, queue and ingress port, unicast and replicated
// flows listed apart); every counter against the model, the replicator's included (copies
// enqueued per queue, copies dropped per queue and per reason); no cell leaked at
// quiescence; reached: flood, group,
// mirror, copy-to-CPU copies, the group and flood rows and TRAP_COPY.
// Plusargs: +frames=N (default 1500), +extra_pct=P, +mir_cpu (the mirror port is the CPU port;
// else a random port).
class ita_test_mc_random extends ita_test_base;
  localparam bit [47:0] MAC_MIR = 48'h02_31_00_00_00_01;
  localparam bit [47:0] MAC_CPY = 48'h02_32_00_00_00_01;
  localparam bit [47:0] MAC_GCPY = 48'h02_33_00_00_00_01;
  int unsigned frames;
  int unsigned extra_pct;
  ita_bridge_setup bs;
  ita_seq_unicast seq;

  function new(ita_cfg_pkg::cfg_t cfg);
    super.new("mc_random", cfg);
    if (!$value$plusargs("frames=%d", frames)) frames = 1500;
    if (!$value$plusargs("extra_pct=%d", extra_pct)) extra_pct = 20;
  endfunction

  local task set_ports(bit [7:0] tx_off);
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      env.regs.set_port(p, 1'b1, !tx_off[p], env.cfg.max_frame);
      env.mdl.tbl.rx_en[p] = 1'b1;
      env.mdl.tbl.tx_en[p] = !tx_off[p];
    end
    repeat (200) @(posedge env.crif.core_clk);
  endtask

  virtual task body();
    bit ok;
    int unsigned n_a;
    reset_all(40, 20);
    init();
    bs = new();
    bs.floods = 1'b1;
    bs.grp_ports = 9'($urandom) | 9'h001;
    bs.mirror_port = env.cfg.nports - 1;
    bs.egr_mirror_port = 2;
    bs.mir_port = $urandom_range(env.cfg.cpu_port);
    // +mir_cpu: the mirror port is the CPU port (list entry, mirror copy and copy to the CPU
    // of one frame all on the CPU port, with the same bytes for the first two)
    if ($test$plusargs("mir_cpu")) bs.mir_port = env.cfg.cpu_port;
    bs.mir_queue = $urandom_range(env.cfg.nqueues - 1);
    bs.untagged_vlan_tagged = 9'h00a;
    bs.tagged_vlans_untagged = 9'h005;
    set_ports(8'h02);
    bs.apply(env);
    for (int unsigned i = 0; i < ita_bridge_setup::NUM_VLANS; i++) begin
      int unsigned vid;
      vid = ita_bridge_setup::vid_list(i);
      bs.entry(env, vid, MAC_MIR, ita_pkg::EMD_PORT, 1 + $urandom_range(env.cfg.nports - 2), 1'b1,
               1'b0);
      bs.entry(env, vid, MAC_CPY, ita_pkg::EMD_PORT, $urandom_range(env.cfg.nports - 1), 1'b0,
               1'b1);
      bs.entry(env, vid, MAC_GCPY, ita_pkg::EMD_GROUP, ita_bridge_setup::GROUP_INDEX, 1'b1, 1'b1);
    end
    $display("%s: %0d MAC entries installed, %0d did not fit; mirror to port %0d queue %0d", name,
             bs.installed, bs.not_installed, bs.mir_port, bs.mir_queue);
    seq = new(env, bs);
    seq.oversize_pct = 0;
    seq.len_cap = edge_cfg ? 1500 : 700;
    seq.extra_da = '{MAC_MIR, MAC_CPY, MAC_GCPY};
    seq.extra_pct = extra_pct;
    random_agents(50);
    env.mdl.lossy = 1'b1;
    n_a = frames / 5;
    for (int unsigned i = 0; i < n_a; i++) void'(env.send(seq.gen_frame(seq.pick_src())));
    env.drain(20000, 64'd3_000_000, ok);
    if (!ok) fail("phase A: traffic did not drain");
    set_ports(8'h00);
    for (int unsigned i = n_a; i < frames; i++) void'(env.send(seq.gen_frame(seq.pick_src())));
    env.drain(20000, 64'd3_000_000, ok);
    if (!ok) fail("phase B: traffic did not drain");
    check_no_leak();
    env.sb.finish();
    check_counters(1'b0);
    tally();
    need_row(ita_mdl_resolver::ROW_FLOOD);
    need_row(ita_mdl_resolver::ROW_GROUP);
    need_row(ita_mdl_resolver::ROW_MIRROR);
    need_row(ita_mdl_resolver::ROW_COPY);
    need_kind(ita_mdl_copy::CK_GROUP);
    need_kind(ita_mdl_copy::CK_MIRROR);
    need_kind(ita_mdl_copy::CK_CPU);
    need_kind(ita_mdl_copy::CK_UNICAST);
    need_trap(ita_pkg::TRAP_COPY);
    need_drop(ita_pkg::DROP_TX_DISABLED);
  endtask
endclass : ita_test_mc_random
