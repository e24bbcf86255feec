// ita_sch_test_random: everything at random together: configuration writes (membership,
// weights, quantum_shift, overhead, shapers), reads of configuration and state, pause on the
// MAC ports, stopped transmitters, arrivals from idle to backlogged with every frame size up
// to the configuration's largest, over +cycles cycles; every decision and response against
// the model.
class ita_sch_test_random extends ita_sch_test_base;
  function new(ita_sch_env env);
    super.new("random", env);
  endfunction

  task body();
    env.disp.fast   = 1'b0;
    env.disp.jitter = 1;
    env.hold_rate   = 50;
    for (longint k = 0; k < cycles; k++) begin
      if (k % 5000 == 0) begin
        for (int g = 0; g < TQ; g++) begin
          env.load[g] = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, 15) * 4 / QPP;
          env.fill[g] = ($urandom_range(0, 4) == 0) ? $urandom_range(1, 5) : 0;
          env.len_kind[g] = $urandom_range(0, 4);
        end
      end
      if (k % 300 == 0) begin
        int p;
        p = $urandom_range(0, NP - 1);
        if (p < NMAC) env.pause_lvl[p] = ($urandom_range(0, 3) == 0);
        env.disp.stall[$urandom_range(0, NP-1)] = ($urandom_range(0, 4) == 0);
      end
      if ($urandom_range(0, 7) == 0 && env.ta_q.size() == 0) begin
        if ($urandom_range(0, 4) == 0) random_write(1'b1);
        else random_read();
      end
      env.tick();
    end
    require(env.n_dec > cycles / 100, "decisions were made");
  endtask
endclass : ita_sch_test_random
