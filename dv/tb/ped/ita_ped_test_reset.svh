// ita_ped_test_reset: resets under traffic. Core resets in the middle of traffic (every read
// context, FIFO and credit restarts empty; the frame in progress on each port's stream must
// complete or end with the abort beat; the models forget every frame, as the queue and buffer
// managers would in the same reset); after each core reset three resets of single clock
// domains, the first of them the control clock domain (the trap stream), the others a
// random MAC port's, each from the shortest length the integration chapter allows (two
// ctrl_clk cycles, 10 ns) to 10 of their cycles (frames read up to shortly after the release
// may be lost, every later one arrives intact). Traffic continues after each reset; at the
// end every cell and credit is back. Plusargs: +core_rst_min, +core_rst_max, core reset length
// in core cycles (16 to 40 unless given; the shortest allowed is 7, 11.2 ns); +port_rst_max,
// longest port reset in its cycles (10 unless given).
class ita_ped_test_reset extends ita_ped_test_base;
  int unsigned rst_min;
  int unsigned rst_max;
  int unsigned port_max;
  int unsigned n_ctrl_rst = 0;  // resets of the control clock domain under traffic

  function new(ita_ped_env env, int unsigned n_frames);
    super.new("reset", env, n_frames);
    if (!$value$plusargs("core_rst_min=%d", rst_min)) rst_min = 16;
    if (!$value$plusargs("core_rst_max=%d", rst_max)) rst_max = 40;
    if (!$value$plusargs("port_rst_max=%d", port_max)) port_max = 10;
  endfunction

  task body();
    macs(85, 1);
    env.busy_pct = 20;
    env.en_toggle_pct = 1;
    env.en_back_pct = 10;
    start_traffic();
    for (int i = 0; i < 3; i++) begin
      env.wait_cycles($urandom_range(2000, 6000));
      $display("RESET core at cycle %0d", env.vif.cyc);
      env.core_reset($urandom_range(rst_min, rst_max));
      for (int j = 0; j < 3; j++) begin
        int unsigned p;
        int unsigned n;
        env.wait_cycles($urandom_range(300, 1500));
        p = (j == 0) ? NM : $urandom_range(0, NM - 1);
        if (p == NM) n_ctrl_rst++;
        $display("RESET port %0d at cycle %0d", p, env.vif.cyc);
        n = env.mac[p].min_reset();
        env.mac[p].start_reset($urandom_range(n, (port_max > n) ? port_max : n));
      end
    end
    env.wait_cycles(3000);
    stop_traffic();
    env.en_toggle_pct = 0;
    env.tx_en = '1;
    send_random(n_frames);
  endtask

  virtual function void check_goals();
    int unsigned n;
    n = 0;
    foreach (env.mac[p]) n += env.mac[p].n_resets;
    require(env.n_core_resets >= 4, "core resets in the middle of traffic");
    require(n >= 9 + NP, "port clock domain resets in the middle of traffic");
    require(n_ctrl_rst == 3 && env.mac[NM].n_resets == 4,
            "control clock domain (trap stream) resets in the middle of traffic");
    require(env.n_pause_changes > 0, "pause crossing measured");
    require(env.sb.n_aborted + env.sb.n_completed_in_reset > 0,
            "a frame in progress at a core reset");
    require(env.sb.n_rx > n_frames, "traffic after the resets");
  endfunction
endclass : ita_ped_test_reset
