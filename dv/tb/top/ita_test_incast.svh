// ita_test_incast: the incast target of the Edge-switch (the specification, "Measurement
// points"): ports 1 to 7 send 1,500-byte frames to port 0 at line rate (the 25GbE spacing)
// while port 0 sends line-rate traffic (1,500-byte frames) to ports 1 to 7. Port 0's
// transmitter must never be idle while its queues hold data, and no frame to ports 1 to 7 may
// be lost.
//
// Admission: port 0's queues together may hold at most PLIM cells (the buffer manager's port
// limit, 4,096 of 16,384), so the incast's excess is dropped by admission at port 0 and never
// exhausts the buffer that the other ports' frames need. Frames to port 0 may be lost to
// admission (reconciled with the counters); frames to ports 1 to 7 may not (an error).
// Idle cycles: from port 0's first transmitted beat until the ingress traffic has ended, every
// cycle of port 0's transmit clock without a valid beat while some queue of port 0 holds a
// packet not yet dequeue-requested (the queue manager's counts, probe q_busy). Prints
// "MEASURE incast_port0_idle_cycles = N tx_cycles" (asserted 0), "MEASURE
// incast_lost_to_other_ports = L frames" (asserted 0), and for information port 0's transmit
// utilization over the measured window and its admission drops. Edge-switch only.
// Plusargs: +frames=N per source port (default 120).
class ita_test_incast extends ita_test_base;
  localparam int unsigned PLIM = 4096;
  int unsigned frames;
  bit measuring;
  bit started;
  longint unsigned idle;
  longint unsigned busy;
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

  virtual task body();
    bit ok;
    longint unsigned lost_other;
    longint unsigned adm0;
    if (!edge_cfg) begin
      fail("incast is the Edge-switch's target: run it in the edge configuration");
      return;
    end
    reset_all(40, 20);
    init();
    bs = new();
    bs.hosts_per_port = 1;
    bs.randomize_tc = 1'b0;
    bs.apply(env);
    env.regs.set_bm_padm(0, 1'b1, PLIM);
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      env.mon[p].ready_pct = 100;
      env.mon[p].pause_en  = 1'b0;
      env.drv[p].gap_mode  = ita_mac_driver::GAP_25G;
    end
    env.mdl.lossy = 1'b1;
    for (int unsigned i = 0; i < frames; i++) begin
      for (int unsigned p = 0; p < env.cfg.nports; p++) begin
        ita_mdl_expect x;
        int unsigned   dst;
        dst = (p == 0) ? 1 + (i % (env.cfg.nports - 1)) : 0;
        x = env.send(ita_seq_fixed::udp_frame(env.new_id(), p, dst, 1500));
        // Only the congested port's frames may be lost (admission); the others may not.
        x.may_lose = (dst == 0);
        foreach (x.copies[j]) x.copies[j].may_lose = (dst == 0);
      end
    end
    idle = 0;
    busy = 0;
    started = 1'b0;
    measuring = 1'b1;
    fork
      watch_tx0();
    join_none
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
    $display("%s: %0d frames to port 0 dropped by admission", name, adm0);
    measure("incast_port0_idle_cycles", idle, "tx_cycles");
    measure("incast_lost_to_other_ports", lost_other, "frames");
    if (idle != 0) fail($sformatf("port 0 idle for %0d transmit cycles with data queued", idle));
    if (lost_other != 0) fail($sformatf("%0d frames to ports 1 to 7 lost", lost_other));
    if (busy == 0) fail("port 0 sent nothing while measured");
  endtask
endclass : ita_test_incast
