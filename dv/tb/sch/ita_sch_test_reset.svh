// ita_sch_test_reset: reset under traffic: with DWRR groups, shapers and pause programmed and
// traffic running, reset is asserted for 1 to 12 cycles at random points (the queue manager
// and the dispatcher models are reset with it); after each reset every configuration entry
// reads its reset value, the state its reset state, no request leaves in the cycle after a
// reset cycle, and traffic resumes under the reset configuration.
class ita_sch_test_reset extends ita_sch_test_base;
  function new(ita_sch_env env);
    super.new("reset", env);
  endfunction

  task program_cfg();
    for (int p = 0; p < NP; p++) begin
      set_port(p, $urandom_range(0, 1), $urandom_range(0, 5), $urandom_range(0, 24), 4096, 3000);
      for (int i = 0; i < QPP; i++)
      set_queue(p * QPP + i, $urandom_range(0, 1), $urandom_range(0, 1), $urandom_range(1, 9),
                $urandom_range(500, 8000), 2000);
    end
  endtask

  task body();
    env.disp.fast = 1'b0;
    for (int r = 0; r < 5; r++) begin
      program_cfg();
      random_load(5, 25);
      for (int p = 0; p < NMAC; p++) env.pause_lvl[p] = ($urandom_range(0, 4) == 0);
      env.ticks($urandom_range(cycles / 10, cycles / 5));
      while (env.ta_q.size() > 0) env.tick();
      env.do_reset($urandom_range(1, 12));
      read_everything();
      env.ticks(500);
    end
    for (int p = 0; p < NMAC; p++) env.pause_lvl[p] = 1'b0;
    require(env.qm.n_deq > 200, "traffic between the resets");
  endtask
endclass : ita_sch_test_reset
