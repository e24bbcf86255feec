// ita_test_line_rate: the line-rate target of the Edge-switch (the specification,
// "Measurement points"): 64-byte frames on every MAC port, uniform unicast to the other seven
// ports, egress always ready, no pause, no drop allowed anywhere.
//
// +gap=zero: tvalid held high from frame to frame. +gap=25g: the 25GbE inter-frame spacing
// (20 byte times, ita_mac_driver GAP_25G). The run sends +frames=N frames (default 20000),
// every one queued at its driver before the first leaves, so no driver runs dry, and prints
// "MEASURE line_rate_<gap>_drops = D frames" (D: frames sent and not delivered, asserted 0),
// and how many frames got a parse result and a descriptor (asserted: every one). While the
// traffic runs, the core-bus monitor reports the longest run of consecutive cycles with a new
// packet at the parser input (for information: the offered rate is 0.625 packets per cycle at
// zero gap; the one-packet-per-cycle target is the parser_burst run's). At the end every
// counter is read back through AXI4-Lite and must equal the model's exactly.
class ita_test_line_rate extends ita_test_base;
  int unsigned frames;
  string gap;
  ita_bridge_setup bs;

  function new(ita_cfg_pkg::cfg_t cfg);
    super.new("line_rate", cfg);
    if (!$value$plusargs("frames=%d", frames)) frames = 20000;
    if (!$value$plusargs("gap=%s", gap)) gap = "zero";
  endfunction

  virtual task body();
    bit ok;
    ita_mac_driver::gap_e gm;
    longint unsigned sent;
    longint unsigned got;
    longint unsigned t0;
    if (!edge_cfg) begin
      fail("line rate is the Edge-switch's target: run it in the edge configuration");
      return;
    end
    if (gap == "zero") gm = ita_mac_driver::GAP_ZERO;
    else if (gap == "25g") gm = ita_mac_driver::GAP_25G;
    else begin
      fail($sformatf("+gap=%s: expected zero or 25g", gap));
      return;
    end
    reset_all(40, 20);
    init();
    bs = new();
    bs.hosts_per_port = 1;
    bs.randomize_tc = 1'b0;
    bs.apply(env);
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      env.mon[p].ready_pct = 100;
      env.mon[p].pause_en  = 1'b0;
      env.drv[p].gap_mode  = gm;
    end
    env.mdl.lossy = 1'b0;
    env.core_mon.clear_stats();
    env.core_mon.measure = 1'b1;
    sent = 0;
    // Every frame is queued in this time step, before any driver takes its first one.
    for (int unsigned i = 0; i < frames; i++) begin
      int unsigned src;
      int unsigned dst;
      src = i % env.cfg.nports;
      dst = (src + 1 + $urandom_range(env.cfg.nports - 2)) % env.cfg.nports;
      void'(env.send(ita_seq_fixed::udp_frame(env.new_id(), src, dst, 64)));
      sent++;
    end
    t0 = env.crif.core_cycle;
    env.drain(5000, 64'd5_000_000, ok);
    env.core_mon.measure = 1'b0;
    if (!ok) fail("traffic did not drain");
    got = env.sb.received;
    $display("line rate (%s): %0d frames sent, %0d delivered, in %0d core cycles", gap, sent, got,
             env.crif.core_cycle - t0);
    measure($sformatf("line_rate_%s_drops", gap), sent - got, "frames");
    if (got != sent) fail($sformatf("%0d of %0d frames delivered", got, sent));
    $display("line rate (%s): parser input: longest run of %0d cycles with a new packet; %0d", gap,
             env.core_mon.best_run, env.core_mon.start_stalls,
             " cycles with a frame start offered and not taken (information)");
    if (env.core_mon.res_count != sent || env.core_mon.desc_count != sent)
      fail($sformatf(
           "%0d frames, %0d parse results, %0d descriptors",
           sent,
           env.core_mon.res_count,
           env.core_mon.desc_count
           ));
    env.sb.finish();
    check_counters(1'b1);
  endtask
endclass : ita_test_line_rate
