// ita_test_random_unicast: random bridged unicast on every MAC port against the scoreboard.
//
// Static MAC entries are installed through AXI4-Lite (ita_bridge_setup); frames have random
// header stacks (ita_hdr_stack) and sizes from 60 bytes to the largest frame, random
// destinations (hosts on other ports mostly; the same port, unknown unicast, broadcast,
// reserved multicast, discard and trap entries, source discard), VLANs (untagged, tagged,
// filtered, unknown), and injected errors (tuser on the last beat, runts, oversize frames on
// ports with a 1518-byte maximum, malformed headers). Egress back-pressure (random tready),
// pause and random ingress gaps, tvalid gaps inside frames included. At the end every counter
// is read back through AXI4-Lite and compared with the model's counts.
// Phase A (a tenth of the frames): receive disabled on port 0, transmit disabled on port 1;
// drained; phase B: every port enabled, and about inj_pct (3) per cent of the frames come
// from the CPU inject port (pipeline and directed modes, ita_seq_unicast::gen_inject). The
// last MAC port has the ingress mirror flag (each frame it forwards also leaves as an
// unedited mirror copy on the configuration's mirror port and queue, port 0 queue 0 after
// reset) and sends 4% of the frames. No route and no group is written: routed frames are
// dropped with DROP_NO_ROUTE (the no-route trap bit is clear), floods and the group entry
// find empty groups (DROP_EMPTY_GROUP); the routing and multicast runs cover those paths.
// At the end every drop reason, trap reason and precedence
// row of the resolver that the release can produce must have been reached by frames whose
// fate was confirmed (received, or dropped as the counters confirm), as the model counts
// them ("reached ..." lines).
// Plusargs: +frames=N (default 2000), +inj_pct=N, +rand_pct=P (stacks drawn by the solver,
// default 10).
class ita_test_random_unicast extends ita_test_base;
  int unsigned frames;
  int unsigned inj_pct;
  ita_bridge_setup bs;
  ita_seq_unicast seq;
  // Confirmed frames of the run by drop reason, trap reason (CPU port) and resolver row
  longint unsigned reached_drop[int unsigned];
  longint unsigned reached_trap[int unsigned];
  longint unsigned reached_row[int unsigned];

  function new(ita_cfg_pkg::cfg_t cfg);
    super.new("random_unicast", cfg);
    if (!$value$plusargs("frames=%d", frames)) frames = 2000;
    if (!$value$plusargs("inj_pct=%d", inj_pct)) inj_pct = 3;
  endfunction

  // Register-level checks of the control slave: scratch register, unmapped addresses and
  // table accesses the owning unit must refuse (SLVERR and TA_STATUS.ERR).
  local task reg_checks();
    bit [31:0] v;
    bit [127:0] d;
    bit err;
    env.regs.write_reg(ita_regs_pkg::REG_SCRATCH, 32'h5a5a_c3c3);
    env.regs.read_reg(ita_regs_pkg::REG_SCRATCH, v);
    if (v != 32'h5a5a_c3c3) fail($sformatf("SCRATCH reads %08x", v));
    env.regs.read_reg(16'h0800, v, 1'b1);
    env.regs.write_reg(16'h0800, 32'h1, 1'b1);
    env.regs.read_reg(ita_regs_pkg::reg_port_ctrl(env.cfg.nports), v, 1'b1);
    env.regs.ta_access(ita_pkg::TBL_EM_CAM, env.cfg.mac_cam, 1'b0, 1'b0, '0, d, err, 1'b1);
    env.regs.ta_access(ita_pkg::TBL_OBS_DROP_CNT, 0, 1'b1, 1'b0, '0, d, err, 1'b1);
    env.regs.ta_access(ita_pkg::TBL_RSV_VLAN, env.cfg.vlans, 1'b0, 1'b0, '0, d, err, 1'b1);
  endtask

  // Queues n frames (inject frames inj_pct per cent when inj is set).
  local task queue_frames(int unsigned n, bit inj);
    for (int unsigned i = 0; i < n; i++) begin
      ita_frame f;
      if (inj && $urandom_range(99) < inj_pct) f = seq.gen_inject();
      else f = seq.gen_frame(seq.pick_src());
      void'(env.send(f));
    end
  endtask

  local task set_ports(bit [7:0] rx_off, bit [7:0] tx_off);
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      int unsigned ml;
      ml = (p % 2 == 1) ? 1518 : env.cfg.max_frame;
      env.regs.set_port(p, !rx_off[p], !tx_off[p], ml);
      env.mdl.tbl.max_len[p] = ml;
      env.mdl.tbl.rx_en[p]   = !rx_off[p];
      env.mdl.tbl.tx_en[p]   = !tx_off[p];
    end
    // The enables cross into the port clocks (receive) or are sampled per frame: let them
    // settle before the next frame arrives.
    repeat (200) @(posedge env.crif.core_clk);
  endtask

  // Every drop reason, trap reason and precedence row of the resolver that this release can
  // produce must have been reached by frames whose fate the run confirmed.
  local function void check_reached();
    ita_pkg::drop_reason_e  need_drop[$];
    ita_pkg::trap_reason_e  need_trap[$];
    ita_mdl_resolver::row_e need_row [$];
    need_drop = '{
        ita_pkg::DROP_RX_DISABLED,
        ita_pkg::DROP_RUNT,
        ita_pkg::DROP_OVERSIZE,
        ita_pkg::DROP_MAC_ERROR,
        ita_pkg::DROP_MALFORMED,
        ita_pkg::DROP_UNKNOWN_VLAN,
        ita_pkg::DROP_VLAN_FILTER,
        ita_pkg::DROP_SAME_PORT,
        ita_pkg::DROP_DISCARD_ENTRY,
        ita_pkg::DROP_EMPTY_GROUP,
        ita_pkg::DROP_NO_ROUTE,
        ita_pkg::DROP_TX_DISABLED,
        ita_pkg::DROP_INJECT_HEADER,
        ita_pkg::DROP_SRC_DISCARD
    };
    need_trap = '{
        ita_pkg::TRAP_NONE,
        ita_pkg::TRAP_RESERVED_MC,
        ita_pkg::TRAP_EM_ENTRY,
        ita_pkg::TRAP_ROUTER_MAC,
        ita_pkg::TRAP_INJECT_DIRECTED
    };
    // Row 2 (inject header out of range) cannot be reached from the ports: the aggregator
    // refuses every such header first (DROP_INJECT_HEADER counted there).
    need_row = '{
        ita_mdl_resolver::ROW_MALFORMED,
        ita_mdl_resolver::ROW_DIRECTED,
        ita_mdl_resolver::ROW_UNKNOWN_VLAN,
        ita_mdl_resolver::ROW_VLAN_FILTER,
        ita_mdl_resolver::ROW_SRC_DISCARD,
        ita_mdl_resolver::ROW_RESERVED_MC,
        ita_mdl_resolver::ROW_NO_ROUTE,
        ita_mdl_resolver::ROW_ROUTER_MAC,
        ita_mdl_resolver::ROW_DISCARD_ENTRY,
        ita_mdl_resolver::ROW_TRAP_ENTRY,
        ita_mdl_resolver::ROW_SAME_PORT,
        ita_mdl_resolver::ROW_FORWARD,
        ita_mdl_resolver::ROW_EMPTY_GROUP,
        ita_mdl_resolver::ROW_EMPTY_FLOOD,
        ita_mdl_resolver::ROW_MIRROR,
        ita_mdl_resolver::ROW_FORWARD_CPU
    };
    foreach (need_drop[i]) begin
      longint unsigned n;
      n = reached_drop.exists(need_drop[i]) ? reached_drop[need_drop[i]] : 0;
      $display("%s: reached drop %s: %0d frames", name, need_drop[i].name(), n);
      if (n == 0) fail($sformatf("drop reason %s not reached", need_drop[i].name()));
    end
    foreach (need_trap[i]) begin
      longint unsigned n;
      n = reached_trap.exists(need_trap[i]) ? reached_trap[need_trap[i]] : 0;
      $display("%s: reached trap %s: %0d frames at the CPU port", name, need_trap[i].name(), n);
      if (n == 0) fail($sformatf("trap reason %s not reached", need_trap[i].name()));
    end
    foreach (need_row[i]) begin
      longint unsigned n;
      n = reached_row.exists(need_row[i]) ? reached_row[need_row[i]] : 0;
      $display("%s: reached resolver row %s: %0d frames", name, need_row[i].name(), n);
      if (n == 0) fail($sformatf("resolver row %s not reached", need_row[i].name()));
    end
  endfunction

  // Adds the scoreboard's tallies of the phase that just finished to the run's.
  local function void tally();
    // A drop counts where both the model and the switch's counter have it
    foreach (env.mdl.cnt.drop[r]) begin
      longint unsigned n;
      n = env.mdl.cnt.drop[r].pkts;
      if (dut_cnt != null && dut_cnt.drop[r].pkts < n) n = dut_cnt.drop[r].pkts;
      if (!reached_drop.exists(r)) reached_drop[r] = 0;
      reached_drop[r] += n;
    end
    foreach (env.sb.trap_by_reason[r]) begin
      if (!reached_trap.exists(r)) reached_trap[r] = 0;
      reached_trap[r] += env.sb.trap_by_reason[r];
    end
    foreach (env.sb.row_count[r]) begin
      if (!reached_row.exists(r)) reached_row[r] = 0;
      reached_row[r] += env.sb.row_count[r];
    end
  endfunction

  virtual task body();
    bit ok;
    int unsigned n_a;
    reset_all(40, 20);
    init();
    reg_checks();
    bs = new();
    bs.mirror_port = env.cfg.nports - 1;
    seq = new(env, bs);
    if ($value$plusargs("rand_pct=%d", seq.rand_pct))
      $display("%s: %0d%% of the stacks by the solver", name, seq.rand_pct);
    // Agents
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      env.drv[p].gap_mode       = ita_mac_driver::GAP_RANDOM;
      env.drv[p].idle_max       = 24;
      env.drv[p].mid_gap_pct    = 2;
      env.mon[p].ready_pct      = 50 + $urandom_range(50);
      env.mon[p].pause_en       = 1'b1;
      env.mon[p].pause_long_pct = 5;
    end
    env.cpu.trap_ready_pct = 60;
    env.mdl.lossy = 1'b1;
    // Phase A: receive disabled on port 0, transmit disabled on port 1 (odd ports accept
    // 1518 bytes at most: oversize frames are sent to them), a tenth of the frames, drained
    // to the end before the ports are enabled again (the enables act per frame).
    set_ports(8'h01, 8'h02);
    bs.apply(env);
    $display("%s: %0d MAC entries installed, %0d did not fit", name, bs.installed,
             bs.not_installed);
    n_a = frames / 10;
    queue_frames(n_a, 1'b0);
    $display("%s: phase A: %0d frames queued, port 0 receive and port 1 transmit disabled", name,
             n_a);
    env.drain(20000, 64'd2_000_000, ok);
    if (!ok) fail("phase A: traffic did not drain");
    // Phase B: every port enabled, CPU injects included
    set_ports(8'h00, 8'h00);
    queue_frames(frames - n_a, 1'b1);
    $display("%s: phase B: %0d frames queued", name, frames - n_a);
    env.drain(20000, 64'd3_000_000, ok);
    if (!ok) fail("phase B: traffic did not drain");
    env.sb.finish();
    check_counters(1'b0);
    tally();
    check_reached();
    $display("%s: latency first beat in to first beat out: min %0d max %0d core cycles", name,
             env.sb.lat_min, env.sb.lat_max);
  endtask
endclass : ita_test_random_unicast
