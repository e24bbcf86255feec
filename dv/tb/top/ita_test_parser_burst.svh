// ita_test_parser_burst: the burst part of the line-rate target (the specification,
// "Measurement points"): the ingress FIFOs are filled and then released at once, and the
// parser and the lookups must accept one packet every cycle over at least 1,000 consecutive
// cycles.
//
// The register map has no control that holds the ingress FIFOs, so the fill is done from
// outside the switch: the testbench stops the core clock (ita_clk_rst_if core_hold) while the
// MAC ports, whose clocks run on, write +burst_frames=N (default 400) 64-byte frames each
// into their ingress FIFOs (tvalid held high; N stays below the FIFO's 512 rows and status
// entries, so no overflow is expected); then the core clock restarts. The frames go to
// uniform destinations over the other seven ports; egress always ready, no pause.
// Measured from the probes while the burst runs: the longest runs of consecutive core cycles
// with a new packet taken at the parser input, with a parse result leaving the parser, with
// a lookup pair (destination and source) entering the exact-match engine and with a packet
// descriptor leaving the resolver. Each is printed as "MEASURE parser_burst_<what> = N
// cycles" and asserted at least TARGET. Every frame must be delivered and the counters must
// equal the model's exactly.
class ita_test_parser_burst extends ita_test_base;
  localparam int unsigned TARGET = 1000;
  int unsigned per_port;
  ita_bridge_setup bs;

  function new(ita_cfg_pkg::cfg_t cfg);
    super.new("parser_burst", cfg);
    if (!$value$plusargs("burst_frames=%d", per_port)) per_port = 400;
  endfunction

  // Waits n rising edges of MAC port 0's receive clock (runs while the core clock is held).
  local task rx_cycles(int unsigned n);
    repeat (n) @(posedge ita_tb_vifs::rx[0].clk);
  endtask

  virtual task body();
    bit ok;
    longint unsigned sent;
    longint unsigned got;
    int unsigned waited;
    if (!edge_cfg) begin
      fail("the parser burst is the Edge-switch's target: run it in the edge configuration");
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
      env.drv[p].gap_mode  = ita_mac_driver::GAP_ZERO;
    end
    env.mdl.lossy = 1'b0;
    // Fill: the core clock stops at its next low phase; the MAC ports write on.
    @(posedge env.crif.core_clk);
    env.crif.core_hold = 1'b1;
    sent = 0;
    for (int unsigned i = 0; i < per_port * env.cfg.nports; i++) begin
      int unsigned src;
      int unsigned dst;
      src = i % env.cfg.nports;
      dst = (src + 1 + $urandom_range(env.cfg.nports - 2)) % env.cfg.nports;
      void'(env.send(ita_seq_fixed::udp_frame(env.new_id(), src, dst, 64)));
      sent++;
    end
    waited = 0;
    while (!env.drivers_idle() && waited < 20 * per_port) begin
      rx_cycles(1);
      waited++;
    end
    if (!env.drivers_idle()) fail("MAC drivers did not finish the fill");
    // Let the last commits reach the FIFOs' write-side pointers.
    rx_cycles(64);
    $display("%s: %0d frames written into the ingress FIFOs with the core clock stopped", name,
             sent);
    // Release: every frame is visible to the core side a few cycles after the clock restarts.
    env.core_mon.clear_stats();
    env.core_mon.measure = 1'b1;
    env.crif.core_hold   = 1'b0;
    env.drain(5000, 64'd2_000_000, ok);
    env.core_mon.measure = 1'b0;
    if (!ok) fail("traffic did not drain");
    measure("parser_burst_packets_in", env.core_mon.best_run, "cycles");
    measure("parser_burst_results", env.core_mon.best_res_run, "cycles");
    measure("parser_burst_lookups", env.core_mon.best_lkp_run, "cycles");
    measure("parser_burst_descriptors", env.core_mon.best_desc_run, "cycles");
    $display("%s: %0d cycles with a frame start offered at the parser and not taken", name,
             env.core_mon.start_stalls);
    if (env.core_mon.best_run < TARGET)
      fail($sformatf(
           "parser took a packet every cycle for %0d cycles at most, target %0d",
           env.core_mon.best_run,
           TARGET
           ));
    if (env.core_mon.best_res_run < TARGET)
      fail($sformatf(
           "a parse result every cycle for %0d cycles at most, target %0d",
           env.core_mon.best_res_run,
           TARGET
           ));
    if (env.core_mon.best_lkp_run < TARGET)
      fail($sformatf(
           "a lookup every cycle for %0d cycles at most, target %0d",
           env.core_mon.best_lkp_run,
           TARGET
           ));
    if (env.core_mon.best_desc_run < TARGET)
      fail($sformatf(
           "a descriptor every cycle for %0d cycles at most, target %0d",
           env.core_mon.best_desc_run,
           TARGET
           ));
    got = env.sb.received;
    measure("parser_burst_drops", sent - got, "frames");
    if (got != sent) fail($sformatf("%0d of %0d frames delivered", got, sent));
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
endclass : ita_test_parser_burst
