// ita_acl_test_ipv6: mostly IPv6 flows and pair entries, mixed with one-slot entries at even and
// odd slots; pairs broken by a one-slot commit on either half (the partner becomes invalid),
// pairs deleted with ipv6 = 1 and valid = 0; lookups perturbing the upper address bits.
class ita_acl_test_ipv6 extends ita_acl_test_base;
  function new(ita_acl_env env);
    super.new("ipv6", env);
    v6_pct = 80;
  endfunction

  task body();
    int n;
    make_flows(IS_EDGE ? 32 : 8);
    n = IS_EDGE ? 48 : 6;
    for (int r = 0; r < rounds; r++) begin
      if (r % 4 == 0) env.set_default(rand_action(1'b1));
      repeat (n) begin
        int unsigned s;
        s = $urandom_range(0, SPEC_NSLOTS / 2 - 1) * 2;
        case ($urandom_range(
            0, 9
        ))
          0: write_entry(s + 1, 1'b0, $urandom_range(5, 30));  // upper half overwritten
          1: write_entry(s, 1'b0, $urandom_range(5, 30));  // lower half overwritten
          2: write_entry(s, 1'b1, 30, 1'b0);  // pair deleted
          default: write_entry(s, 1'b1, $urandom_range(5, 30));
        endcase
      end
      repeat (4) env.read_slot($urandom_range(0, SPEC_NSLOTS - 1));
      traffic(lookups);
      env.drain();
    end
  endtask
endclass : ita_acl_test_ipv6
