// ita_sch_test_pause: pause levels on the MAC ports raised and dropped at random (periods of
// 1 to 400 cycles, some of one cycle) under backlogged strict-priority and DWRR traffic: no
// decision for a paused port (pause acts at frame boundaries: decisions already made
// complete), decisions resume when pause drops; every decision against the model.
class ita_sch_test_pause extends ita_sch_test_base;
  longint hold_until[NP];

  function new(ita_sch_env env);
    super.new("pause", env);
  endfunction

  task body();
    env.disp.fast = 1'b0;
    for (int p = 0; p < NP; p++) begin
      for (int i = 0; i < QPP; i++) begin
        set_queue(p * QPP + i, i < QPP / 2, 1'b0, i + 1, 0, 0);
        env.fill[p*QPP+i] = (i % 2 == 0) ? 3 : 0;
        env.load[p*QPP+i] = (i % 2 == 0) ? 0 : 5;
      end
      hold_until[p] = 0;
    end
    for (longint k = 0; k < cycles; k++) begin
      for (int p = 0; p < NMAC; p++) begin
        if (env.n >= hold_until[p]) begin
          env.pause_lvl[p] = !env.pause_lvl[p];
          hold_until[p] = env.n + (($urandom_range(0, 3) == 0) ? 1 : $urandom_range(1, 400));
        end
      end
      if (k % 173 == 0) random_read();
      env.tick();
    end
    require(env.n_paused_ready > 0, "a port with data and credit held by pause");
    require(env.n_dec_pause_edge > 0, "a decision in the last cycle before pause rises");
  endtask
endclass : ita_sch_test_pause
