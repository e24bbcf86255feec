// ita_test_incast: the incast target (the specification, "Measurement points"), in both
// configurations. Port 0 is the congested port: the other MAC ports send 1,500-byte frames to
// port 0 while port 0 sends line-rate traffic (1,500-byte frames, the 25GbE spacing) to them.
// Port 0's transmitter must never be idle while its queues hold data, and no frame to the
// other ports may be lost.
//
// Offered load. Edge-switch: ports 1 to 7 at line rate (the 25GbE spacing), the target as the
// specification states it; the 512-bit core carries all eight ports. Lab-min: its 128-bit core
// carries 80 Gb/s, less than its four ports at line rate, so four line-rate ports would lose
// frames to ingress overflow whatever their destination. Ports 1 to 3 therefore send at
// LAB_PACE_NUM / LAB_PACE_DEN of line rate (LAB_EXTRA idle beats after each frame's 25GbE
// spacing: about 316 beats a frame instead of 190), port 0 at line rate: 2.8 ports' worth of
// line rate into the core (about 69 Gb/s of frame bytes), and 1.8 times port 0's rate towards
// port 0, so port 0 stays congested. Port 0 sends frames x LAB_PACE_DEN / LAB_PACE_NUM frames,
// so that it sends for as long as the paced ports do.
//
// Admission: port 0's queues together may hold at most PLIM cells (the buffer manager's port
// limit): Edge-switch 4,096 of 16,384; Lab-min 48 of 256 (two 1,500-byte frames of 24 cells;
// with a frame in writing at each of the four ports, a frame of each other port queued or in
// transmission and port 0's frame in transmission, 240 cells at most), so the incast's excess
// is dropped by admission at port 0 and never exhausts the buffer that the other ports' frames
// need. Frames to port 0 may be lost to admission (reconciled with the counters); frames to
// the other ports may not (an error).
// Idle cycles: from port 0's first transmitted beat until the ingress traffic has ended, every
// cycle of port 0's transmit clock without a valid beat while some queue of port 0 holds a
// packet not yet dequeue-requested (the queue manager's counts, probe q_busy). Prints
// "MEASURE incast_port0_idle_cycles = N tx_cycles" (asserted 0), "MEASURE
// incast_lost_to_other_ports = L frames" (asserted 0), and for information port 0's transmit
// utilization over the measured window and its admission drops.
// Plusargs: +frames=N per source port (default 120; Lab-min's port 0 sends N x 5 / 3).
class ita_test_incast extends ita_test_base;
  localparam int unsigned PLIM_EDGE = 4096;
  localparam int unsigned PLIM_LAB = 48;
  localparam int unsigned LAB_PACE_NUM = 3;
  localparam int unsigned LAB_PACE_DEN = 5;
  localparam int unsigned LAB_EXTRA = 125;
  int unsigned frames;
  bit measuring;
  bit started;
  longint unsigned idle;
  longint unsigned busy;
  // Core bus at the parser input over the measured window (information): cycles, cycles with
  // a word taken, cycles with a word offered and not taken, cycles without the buffer
  // manager's ready towards the parser
  longint unsigned core_cycles;
  longint unsigned core_words;
  longint unsigned core_held;
  longint unsigned core_bm_bp;
  ita_bridge_setup bs;

  function new(ita_cfg_pkg::cfg_t cfg);
    super.new("incast", cfg);
    if (!$value$plusargs("frames=%d", frames)) frames = 120;
  endfunction

  local task watch_tx0();
    virtual ita_mac_tx_if v;
    v = env.mon[0].vif;
    forever begin
      @(posedge v.clk);
      if (!measuring) continue;
      if (v.tvalid) started = 1'b1;
      if (!started) continue;
      if (v.tvalid) busy++;
      else if (env.core_mon.vif.q_busy[0]) idle++;
    end
  endtask

  local task watch_core();
    virtual ita_core_probe_if v;
    v = env.core_mon.vif;
    forever begin
      @(posedge v.clk);
      if (!measuring) continue;
      core_cycles++;
      if (v.prs_vld && v.prs_rdy) core_words++;
      if (v.prs_vld && !v.prs_rdy) core_held++;
      if (!v.prs_out_rdy) core_bm_bp++;
    end
  endtask

  // Sends one frame from port src to port dst; only frames to port 0 may be lost (admission).
  local function void send_one(int unsigned src, int unsigned dst);
    ita_mdl_expect x;
    x = env.send(ita_seq_fixed::udp_frame(env.new_id(), src, dst, 1500));
    x.may_lose = (dst == 0);
    foreach (x.copies[j]) x.copies[j].may_lose = (dst == 0);
  endfunction

  // Lab-min: port src sends n frames to port 0, each LAB_EXTRA idle beats after the previous
  // one's 25GbE spacing has ended (the driver idle).
  local task paced(int unsigned src, int unsigned n);
    virtual ita_mac_rx_if v;
    v = env.drv[src].vif;
    for (int unsigned i = 0; i < n; i++) begin
      while (!env.drv[src].idle()) @(posedge v.clk);
      repeat (LAB_EXTRA) @(posedge v.clk);
      send_one(src, 0);
    end
  endtask

  virtual task body();
    bit ok;
    longint unsigned lost_other;
    longint unsigned adm0;
    int unsigned paced_done;
    reset_all(40, 20);
    init();
    bs = new();
    bs.hosts_per_port = 1;
    bs.randomize_tc = 1'b0;
    bs.apply(env);
    env.regs.set_bm_padm(0, 1'b1, edge_cfg ? PLIM_EDGE : PLIM_LAB);
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      env.mon[p].ready_pct = 100;
      env.mon[p].pause_en  = 1'b0;
      env.drv[p].gap_mode  = ita_mac_driver::GAP_25G;
    end
    env.mdl.lossy = 1'b1;
    if (edge_cfg) begin
      for (int unsigned i = 0; i < frames; i++) begin
        for (int unsigned p = 0; p < env.cfg.nports; p++)
        send_one(p, (p == 0) ? 1 + (i % (env.cfg.nports - 1)) : 0);
      end
    end else begin
      for (int unsigned i = 0; i < (frames * LAB_PACE_DEN) / LAB_PACE_NUM; i++)
      send_one(0, 1 + (i % (env.cfg.nports - 1)));
    end
    idle = 0;
    busy = 0;
    started = 1'b0;
    measuring = 1'b1;
    paced_done = 0;
    core_cycles = 0;
    core_words = 0;
    core_held = 0;
    core_bm_bp = 0;
    fork
      watch_tx0();
      watch_core();
    join_none
    if (!edge_cfg) begin
      for (int unsigned p = 1; p < env.cfg.nports; p++) begin
        automatic int unsigned pp = p;
        fork
          begin
            paced(pp, frames);
            paced_done++;
          end
        join_none
      end
      while (paced_done < env.cfg.nports - 1) @(posedge env.crif.core_clk);
    end
    while (!env.drivers_idle()) @(posedge env.crif.core_clk);
    measuring = 1'b0;
    env.drain(20000, 64'd3_000_000, ok);
    if (!ok) fail("traffic did not drain");
    env.sb.finish();
    check_counters(1'b0);
    lost_other = 0;
    foreach (env.sb.all[i]) begin
      ita_mdl_expect x;
      x = env.sb.all[i];
      foreach (x.copies[j])
      if (x.copies[j].port != 0 && x.copies[j].state == ita_mdl_copy::CS_LOST) lost_other++;
    end
    adm0 = 0;
    for (int unsigned q = 0; q < env.cfg.nqueues; q++) adm0 += dut_cnt.qdrop[q].pkts;
    $display(
        "%s: port 0: %0d transmit cycles with a beat, %0d idle with data queued (%0d.%02d%% %s)",
        name, busy, idle, (busy * 100) / (busy + idle + 1),
        ((busy * 10000) / (busy + idle + 1)) % 100, "busy");
    $display("%s: %0d frames to port 0 dropped by admission, %0d frames lost to ingress overflow",
             name, adm0, dut_cnt.drop[ita_pkg::DROP_ING_OVERFLOW].pkts);
    $display(
        "%s: parser input over the window: %0d core cycles, %0d with a word taken, %0d %s %0d %s",
        name, core_cycles, core_words, core_held, "with a word held back,", core_bm_bp,
        "without the buffer manager's ready (information)");
    measure("incast_port0_idle_cycles", idle, "tx_cycles");
    measure("incast_lost_to_other_ports", lost_other, "frames");
    if (idle != 0) fail($sformatf("port 0 idle for %0d transmit cycles with data queued", idle));
    if (lost_other != 0)
      fail($sformatf("%0d frames to ports 1 to %0d lost", lost_other, env.cfg.nports - 1));
    if (busy == 0) fail("port 0 sent nothing while measured");
  endtask
endclass : ita_test_incast
