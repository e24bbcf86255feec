// ita_acl_test_reset: rounds of a populated table, a lookup in every cycle, and a reset in the
// middle of the traffic (lookups go on through it): no result of a lookup from before the
// reset may appear after it, lookups after it miss with the reset default action until entries
// are written again, o_init_done rises after the sweep, the status counts no commit, every
// slot reads back zero, and a commit without staging writes commits the zeroed staging (a
// catch-all entry).
class ita_acl_test_reset extends ita_acl_test_base;
  function new(ita_acl_env env);
    super.new("reset", env);
  endfunction

  task body();
    make_flows(IS_EDGE ? 16 : 8);
    for (int r = 0; r < rounds; r++) begin
      int     at;
      longint rel;
      longint rise;
      env.set_default(rand_action(1'b1));
      repeat (IS_EDGE ? 32 : 8) begin
        int unsigned s;
        s = $urandom_range(0, SPEC_NSLOTS - 1);
        write_entry(s, (s % 2 == 0) && ($urandom_range(0, 1) == 1), 20);
      end
      at   = $urandom_range(lookups / 4, lookups / 2);
      rise = -1;
      rel  = -1;
      for (int i = 0; i < lookups || rise < 0; i++) begin
        env.wait_cycle();
        if (i == at) begin
          env.vif.rst_n = 1'b0;
          env.exp_q.delete();
        end
        if (i == at + 5) begin
          env.vif.rst_n = 1'b1;
          env.model.clear();
          rel = env.cyc;
        end
        if (rel >= 0 && rise < 0 && env.vif.init_done) rise = env.cyc;
        if (rel >= 0 && rise < 0 && env.cyc - rel > 4 * SPEC_NSLOTS + 64) begin
          env.error("o_init_done does not rise after the reset");
          rise = env.cyc;
        end
        random_lookup();
      end
      env.wait_cycle();
      env.idle();
      if (rise - rel < SPEC_NSLOTS || rise - rel > SPEC_NSLOTS + 3) begin
        env.error($sformatf("o_init_done after %0d cycles, expected %0d", rise - rel, SPEC_NSLOTS));
      end
      env.drain();
      env.read_cfg();
      repeat (IS_EDGE ? 16 : SPEC_NSLOTS) env.read_slot($urandom_range(0, SPEC_NSLOTS - 1));
      env.commit($urandom_range(SPEC_NSLOTS / 2, SPEC_NSLOTS - 1), ctl(1'b1, 1'b0, rand_action(1'b1)
                 ));
      traffic(lookups / 4);
      env.drain();
    end
  endtask
endclass : ita_acl_test_reset
