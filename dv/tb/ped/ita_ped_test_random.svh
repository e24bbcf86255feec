// ita_ped_test_random: random traffic on every port in phases of changing knobs: MAC
// back-pressure, pause toggling, dequeue rate, merge busy, occasional transmit-enable flips,
// multicast copies (the CPU port among them), bad cell counts, frames from 60 bytes to the
// largest. Run with +tx_mix, the MAC ports run on different, slower clocks.
class ita_ped_test_random extends ita_ped_test_base;
  function new(ita_ped_env env, int unsigned n_frames);
    super.new("random", env, n_frames);
  endfunction

  function void knobs();
    int unsigned pick[$];
    pick = '{30, 60, 90, 100};
    foreach (env.mac[p]) begin
      env.mac[p].ready_pct = pick[$urandom_range(0, 3)];
      env.mac[p].pause_on  = (p < NM) && ($urandom_range(0, 1) == 1);
      env.mac[p].pause_pct = $urandom_range(10, 60);
    end
    env.sched.rsp_pct       = $urandom_range(20, 100);
    // Now and then frames are dequeued to paused ports too: the dispatcher sends them (pause
    // acts through the scheduler only).
    env.sched.respect_pause = ($urandom_range(0, 3) != 0);
    env.busy_pct            = $urandom_range(0, 40);
    env.en_toggle_pct       = $urandom_range(1, 2);
    env.en_back_pct         = 10;
    long_pct                = $urandom_range(0, 25);
    $display("PHASE cycle %0d: dequeue %0d%% (pause %0d), busy %0d%%, enable flips %0d/1000, %s",
             env.vif.cyc, env.sched.rsp_pct, env.sched.respect_pause, env.busy_pct,
             env.en_toggle_pct, $sformatf("long %0d%%", long_pct));
  endfunction

  task body();
    int unsigned left;
    int unsigned n;
    left = n_frames;
    while (left > 0) begin
      knobs();
      n = (left < 150) ? left : 150;
      send_random(n);
      left -= n;
    end
    env.en_toggle_pct = 0;
    env.tx_en = '1;
    env.sched.respect_pause = 1;
  endtask

  virtual function void check_goals();
    require(env.sb.n_rx > n_frames / 2, "frames received");
    require(env.sb.n_cpu_rx > 0 && env.sb.n_mcast_rx > 0 && env.sb.n_bad_rx > 0,
            "trap stream, multicast copies and bad cell counts");
    require(env.n_pause_changes > 0 && env.sched.n_pause_hold > 0, "pause crossing");
    require(env.sb.n_drop_evt > 0 && env.sb.n_drop_held > 0, "discarded frames, events held");
  endfunction
endclass : ita_ped_test_random
