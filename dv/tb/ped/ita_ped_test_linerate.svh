// ita_ped_test_linerate: the MACs always ready, no pause. Phase 1: 64-byte frames back to back
// on every port, the scheduler model keeping each port's queue filled; over a window of
// tx_clk cycles (opened once o_init_done is up, the table preload written and 600 core
// cycles of traffic passed) each MAC port's busy share is measured. On Edge-switch the specification's
// rate rule covers every port at line rate (one beat per tx_clk cycle, 64 bits at
// 390.625 MHz): every cycle of the window must carry a beat. On Lab-min the 128-bit core is
// below four ports at line rate (specification: not sustainable), the share is reported only.
// Phase 2: largest frames on every port at once beside a disabled port whose discarded frames
// compete for the read slots; the monitors check that no started frame is underrun.
class ita_ped_test_linerate extends ita_ped_test_base;
  int unsigned window      = 4000;  // tx_clk cycles
  real         share [NM];

  function new(ita_ped_env env, int unsigned n_frames);
    super.new("linerate", env, n_frames);
    bad_pct   = 0;
    mcast_pct = 0;
    max_pend  = 1000;
  endfunction

  // Keep every port listed in ports with at least depth frames of len bytes to dequeue.
  task feed(int unsigned ports[$], int unsigned len, int unsigned depth, int unsigned total);
    int unsigned sent;
    sent = 0;
    while (sent < total) begin
      bit any;
      any = 0;
      foreach (ports[i]) begin
        if (env.sched.pend[ports[i]].size() < depth) begin
          int unsigned one_port[$];
          one_port.push_back(ports[i]);
          send_buf(len, one_port, 0);
          sent++;
          any = 1;
        end
      end
      if (!any) @(posedge env.vif.clk);
    end
  endtask

  task measure();
    // The unit takes no dequeue before o_init_done (the next-hop sweep, NHOPS cycles after the
    // core reset; chapter, Next-hop rewrite half) and the bench's table preload follows it:
    // wait for both, then for the ports to be busy, then open the window.
    while (!(env.init_seen && env.vif.init_done && env.ta.preload_done())) @(posedge env.vif.clk);
    env.wait_cycles(600);
    foreach (env.mac[p]) begin
      env.mac[p].m_cycles = 0;
      env.mac[p].m_beats  = 0;
      env.mac[p].measure  = 1;
    end
    while (env.mac[0].m_cycles < window) @(posedge env.vif.clk);
    foreach (env.mac[p]) env.mac[p].measure = 0;
  endtask

  task body();
    int unsigned ports[$];
    int unsigned per_port;
    macs(100, 0);
    env.sched.rsp_pct = 100;
    for (int unsigned p = 0; p < NP; p++) ports.push_back(p);
    // Phase 1: enough frames for the warm-up and the window on every port.
    per_port = (600 + 2 * window) / 8;
    fork
      feed(ports, 64, 3, per_port * NP);
      measure();
    join
    for (int unsigned p = 0; p < NM; p++) begin
      share[p] = real'(env.mac[p].m_beats) / real'((env.mac[p].m_cycles == 0) ? 1 :
                                                    env.mac[p].m_cycles);
      $display("LINERATE port %0d: %0d beats in %0d tx_clk cycles (%0.2f%%)", p,
               env.mac[p].m_beats, env.mac[p].m_cycles, 100.0 * share[p]);
    end
    env.drain();
    // Phase 2: largest frames everywhere, port 0 disabled.
    env.tx_en[0] = 0;
    feed(ports, CFG.MAX_FRAME_B, 2, n_frames);
    env.drain();
    env.tx_en[0] = 1;
  endtask

  virtual function void check_goals();
    bit all;
    all = 1;
    for (int unsigned p = 0; p < NM; p++) begin
      if (env.mac[p].m_cycles < window - 10) all = 0;
    end
    require(all, "measurement window on every MAC port");
    if (cut_through(CFG, RD_LAT)) begin
      for (int unsigned p = 0; p < NM; p++) begin
        if (env.mac[p].m_beats != env.mac[p].m_cycles) begin
          error($sformatf(
                "port %0d busy in %0d of %0d tx_clk cycles, line rate needs all",
                p,
                env.mac[p].m_beats,
                env.mac[p].m_cycles
                ));
        end
      end
      if (errors == 0) begin
        $display("LINERATE 64-byte frames on all %0d MAC ports: every tx_clk cycle carries a beat",
                 NM);
      end else begin
        $display("LINERATE 64-byte frames on all %0d MAC ports: below line rate", NM);
      end
    end else begin
      $display("LINERATE not a target in this configuration (core below the ports' sum)");
    end
    require(env.sb.n_drop_evt > 0, "discarded frames competing for the read slots");
    require(env.underruns() == 0, "no underrun");
  endfunction
endclass : ita_ped_test_linerate
