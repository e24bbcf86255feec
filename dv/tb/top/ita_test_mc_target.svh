// ita_test_mc_target: the multicast target of the Edge-switch (the specification,
// "Measurement points"): port 0 receives 256-byte frames at line rate (the 25GbE spacing) for
// a group of all eight ports; no ingress drop, every copy delivered in order.
//
// The group (GROUP) lists the eight MAC ports, untagged, without excluding the ingress port
// (the group returns a copy to its source port); MAC_MC in the untagged VLAN points to it.
// Port 0 sends +frames=N (default 2000) frames of 256 bytes (Ethernet / IPv4 / UDP) with the
// 25GbE spacing, every one queued before the first leaves; the other ports send nothing;
// egress always ready, no pause. Prints "MEASURE mc_target_ingress_drops = D frames" (drops
// of every reason, from the drop counters; asserted 0), "MEASURE mc_target_copies_lost = L
// copies" (copies predicted and not delivered; asserted 0) and, for information, the copies
// delivered and the frame rate offered (frames per microsecond). Every copy is checked by
// the scoreboard (per port in frame order, bytes); counters exact (strict). Edge-switch only.
class ita_test_mc_target extends ita_test_base;
  localparam bit [47:0] MAC_MC = 48'h01_00_5e_00_00_01;
  localparam int unsigned GROUP = 7;
  int unsigned frames;
  ita_bridge_setup bs;

  function new(ita_cfg_pkg::cfg_t cfg);
    super.new("mc_target", cfg);
    if (!$value$plusargs("frames=%d", frames)) frames = 2000;
  endfunction

  virtual task body();
    bit ok;
    longint unsigned t0;
    longint unsigned t1;
    longint unsigned drops;
    ita_mdl_tables::group_t g;
    if (!edge_cfg) begin
      fail("the multicast target is the Edge-switch's: run it in the edge configuration");
      return;
    end
    reset_all(40, 20);
    init();
    bs = new();
    bs.hosts_per_port = 1;
    bs.randomize_tc = 1'b0;
    bs.apply(env);
    g = '{base: 100, len: env.cfg.nports, excl_src: 1'b0};
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      ita_mdl_tables::rep_t e;
      e = '{port: p, untagged: 1'b1, vid: ita_bridge_setup::VID_UNTAGGED, routed: 0, nhop: 0};
      env.mdl.tbl.rep[100+p] = e;
      env.regs.set_rep(100 + p, e);
    end
    env.mdl.tbl.group[GROUP] = g;
    env.regs.set_group(GROUP, g);
    bs.entry(env, ita_bridge_setup::VID_UNTAGGED, MAC_MC, ita_pkg::EMD_GROUP, GROUP);
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      env.mon[p].ready_pct = 100;
      env.mon[p].pause_en  = 1'b0;
      env.drv[p].gap_mode  = ita_mac_driver::GAP_25G;
    end
    env.mdl.lossy = 1'b0;
    env.read_mc   = 1'b1;
    for (int unsigned i = 0; i < frames; i++) begin
      ita_frame f;
      f = ita_seq_fixed::udp_frame(env.new_id(), 0, 1, 256);
      for (int k = 0; k < 6; k++) f.data[k] = MAC_MC[8*(5-k)+:8];
      void'(env.send(f));
    end
    t0 = env.crif.core_cycle;
    while (!env.drivers_idle()) @(posedge env.crif.core_clk);
    t1 = env.crif.core_cycle;
    env.drain(5000, 64'd2_000_000, ok);
    if (!ok) fail("traffic did not drain");
    env.sb.finish();
    check_counters(1'b1);
    drops = dut_drop_total(dut_cnt);
    for (int unsigned r = 0; r < ita_pkg::NUM_DROP_REASONS; r++) drops += dut_cnt.mc_drop[r].pkts;
    $display("%s: %0d frames offered on port 0 in %0d core cycles (%0d.%02d frames per us), %0d %s",
             name, frames, t1 - t0, (frames * 625) / (t1 - t0),
             ((frames * 62500) / (t1 - t0)) % 100, env.sb.received, "copies delivered");
    measure("mc_target_ingress_drops", drops, "frames");
    measure("mc_target_copies_lost", env.sb.lost_copies + env.sb.lost * env.cfg.nports, "copies");
    measure("mc_target_copies_delivered", env.sb.received, "copies");
    if (drops != 0) fail($sformatf("%0d drops", drops));
    if (env.sb.received != frames * env.cfg.nports)
      fail($sformatf("%0d copies delivered, %0d expected", env.sb.received, frames * env.cfg.nports
           ));
  endtask
endclass : ita_test_mc_target
