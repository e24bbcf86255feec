// ita_acl_test_update: a lookup in every cycle while commits follow one another: new entries
// (one-slot and pairs, mostly in the low slots that the flows hit first), the last entry
// re-committed with only its action changed (staging kept), deletions, one-slot commits over a
// half of a pair, and reads of slots between them. Each result must equal the table before or
// after the commit in flight (section "Commit and atomicity").
class ita_acl_test_update extends ita_acl_test_base;
  function new(ita_acl_env env);
    super.new("update", env);
  endfunction

  task body();
    bit          stop;
    int unsigned last;
    bit          last_pair;
    make_flows(IS_EDGE ? 16 : 6);
    env.set_default(rand_action(1'b1));
    for (int unsigned s = 0; s < SPEC_NSLOTS; s++) begin
      write_entry(s, (s % 2 == 0) && ($urandom_range(0, 99) < v6_pct), 20);
    end
    last = 0;
    last_pair = 1'b0;
    stop = 1'b0;
    fork
      begin
        while (!stop) begin
          env.wait_cycle();
          random_lookup();
        end
        env.wait_cycle();
        env.idle();
      end
      begin
        for (int i = 0; i < commits; i++) begin
          int unsigned s;
          s = ($urandom_range(0, 3) == 0) ? $urandom_range(0, SPEC_NSLOTS - 1) :
              $urandom_range(0, (SPEC_NSLOTS > 32 ? 32 : SPEC_NSLOTS) - 1);
          case ($urandom_range(
              0, 9
          ))
            0, 1, 2: begin
              // Action only: staging still holds the last entry.
              env.commit(last, ctl(1'b1, last_pair, rand_action(1'b1)));
            end
            3: begin
              write_entry(s, 1'b0, 20, 1'b0);
              last = s;
              last_pair = 1'b0;
            end
            4: env.read_slot(s);
            default: begin
              last_pair = (s % 2 == 0) && ($urandom_range(0, 99) < v6_pct);
              write_entry(s, last_pair, $urandom_range(5, 30));
              last = s;
            end
          endcase
          if (env.model.slots[last].valid == 1'b0) last_pair = 1'b0;
        end
        stop = 1'b1;
      end
    join
    env.drain();
  endtask
endclass : ita_acl_test_update
