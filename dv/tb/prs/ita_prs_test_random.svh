// ita_prs_test_random: constrained-random header stacks (every supported combination, every
// header size, malformations, stacks past the parser's limits, sizes up to 2,048 bytes),
// random start lanes, shared words, idle cycles, output back-pressure, delayed credits, random
// result holds and error marks; every result against the reference model.
class ita_prs_test_random extends ita_prs_test_base;
  function new(ita_prs_env env, int unsigned n_frames, int unsigned nports);
    super.new("random", env, n_frames, nports);
  endfunction

  virtual task body();
    ita_frame q[$];
    for (int unsigned i = 0; i < n_frames; i++) q.push_back(random_frame(0, 5));
    env.drv.place = ita_core_bus_drv::PLACE_RANDOM;
    env.drv.idle_pct = 10;
    env.rdy_pct = 85;
    env.stall_max = 3;
    env.credit_dmin = 1;
    env.credit_dmax = 20;
    env.hold_pct = 5;
    env.hold_max = 3;
    env.drv.run(q);
  endtask
endclass : ita_prs_test_random
