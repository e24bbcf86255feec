// ita_prs_test_backpressure: random stacks packed back to back under heavy output
// back-pressure, while the buffer-manager model withholds descriptor credits for long bursts
// and the result hold comes in bursts, so the parser runs out of credits and stalls its input
// without losing, repeating or reordering a word or a result.
class ita_prs_test_backpressure extends ita_prs_test_base;
  function new(ita_prs_env env, int unsigned n_frames, int unsigned nports);
    super.new("backpressure", env, n_frames, nports);
  endfunction

  virtual task body();
    ita_frame q[$];
    // Phase 1: heavy output back-pressure, credits returned after a random delay.
    for (int unsigned i = 0; i < n_frames; i++) q.push_back(random_frame($urandom_range(0, 1), 5));
    env.drv.place = ita_core_bus_drv::PLACE_PACKED;
    env.rdy_pct = 40;
    env.stall_max = 20;
    env.credit_dmin = 1;
    env.credit_dmax = 80;
    env.wh_pct = 5;
    env.wh_max = 150;
    env.hold_pct = 10;
    env.hold_max = 6;
    env.drv.run(q);
    // Phase 2: output ready, credits withheld: the parser must run out of credits.
    q.delete();
    for (int unsigned i = 0; i < n_frames; i++) q.push_back(random_frame(1, 5));
    env.rdy_pct = 95;
    env.stall_max = 2;
    env.credit_dmin = 20;
    env.credit_dmax = 200;
    env.wh_pct = 20;
    env.wh_max = 300;
    env.hold_pct = 2;
    env.hold_max = 2;
    env.drv.run(q);
  endtask
endclass : ita_prs_test_backpressure
