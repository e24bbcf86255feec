// ita_acl_test_random: rounds of random commits (one-slot entries and IPv6 pairs with sparse,
// overlapping masks over the keys of a few flows; some with actions a write must refuse), the
// refused accesses of section "Table access", a default action now and then, read-back of
// some slots, then a lookup in every cycle against the lowest-index search of the model.
class ita_acl_test_random extends ita_acl_test_base;
  function new(ita_acl_env env);
    super.new("random", env);
  endfunction

  task refused();
    int unsigned s;
    s = $urandom_range(0, SPEC_NSLOTS / 2 - 1) * 2 + 1;
    env.commit(s, ctl(1'b1, 1'b1, rand_action(1'b1)));  // IPv6 at an odd slot
    env.commit($urandom_range(SPEC_NSLOTS, 65535), ctl(1'b1, 1'b0, rand_action(1'b1)));
    env.commit($urandom_range(0, SPEC_NSLOTS - 1), ctl(1'b1, 1'b0, rand_action(1'b0)));
    env.read_expect_err({16'($urandom_range(0, SPEC_NSLOTS - 1)), 4'($urandom_range(4, 7))},
                        "word 4 to 7");
    env.read_expect_err({16'($urandom_range(0, SPEC_NSLOTS - 1)), 4'($urandom_range(9, 15))},
                        "word above 8");
    env.read_expect_err({16'($urandom_range(SPEC_NSLOTS, 65535)), 4'($urandom_range(0, 8))},
                        "slot above the table");
    env.write_expect_err(SPEC_TBL_ENTRY, {
                         16'($urandom_range(0, SPEC_NSLOTS - 1)), 4'($urandom_range(9, 15))},
                         128'($urandom), "word above 8");
    env.write_expect_err(SPEC_TBL_CFG, $urandom_range(1, 9), 128'($urandom), "status or above");
    env.set_default(rand_action(1'b0));
  endtask

  task body();
    int n;
    make_flows(IS_EDGE ? 32 : 10);
    n = IS_EDGE ? 48 : 6;
    for (int r = 0; r < rounds; r++) begin
      if (r % 3 == 0) env.set_default(rand_action(1'b1));
      if (r % 5 == 1) refused();
      repeat (n) begin
        int unsigned s;
        bit          pair;
        s = $urandom_range(0, SPEC_NSLOTS - 1);
        pair = (s % 2 == 0) && ($urandom_range(0, 99) < v6_pct);
        write_entry(s, pair, $urandom_range(5, 30), $urandom_range(0, 9) != 0);
      end
      repeat (4) env.read_slot($urandom_range(0, SPEC_NSLOTS - 1));
      env.read_cfg();
      traffic(lookups);
      env.drain();
    end
  endtask
endclass : ita_acl_test_random
