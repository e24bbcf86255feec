// ita_sch_test_spdwrr: per port the upper queues in the strict-priority group (half of them),
// the lower ones in the DWRR group and backlogged, the strict-priority queues with random
// arrivals and the highest one behind a queue shaper (10 % of 25 Gb/s): the strict-priority
// group above the DWRR group, strict priority inside it, a shaped queue held back while its
// tokens are out and the queues below it served meanwhile; every decision against the model.
class ita_sch_test_spdwrr extends ita_sch_test_base;
  function new(ita_sch_env env);
    super.new("spdwrr", env);
  endfunction

  task body();
    env.disp.fast = 1'b0;
    for (int p = 0; p < NP; p++) begin
      set_port(p, 1'b0, $urandom_range(0, 4), 0, 0, 0);
      for (int i = 0; i < QPP; i++) begin
        int g;
        g = p * QPP + i;
        if (i < QPP / 2) begin
          set_queue(g, 1'b1, 1'b0, $urandom_range(1, 20), 0, 0);
          env.fill[g] = 4;
        end else if (i == QPP - 1) begin
          set_queue(g, 1'b0, 1'b1, 1, SPEC_LINE_RATE / 10, 3000);
          env.load[g] = 40;
        end else begin
          set_queue(g, 1'b0, 1'b0, 1, 0, 0);
          env.load[g] = 8;
        end
      end
    end
    for (longint k = 0; k < cycles; k++) begin
      if (k % 211 == 0) random_read();
      env.tick();
    end
    require(env.n_sp_over_dwrr > 0, "a strict-priority decision while the DWRR group had a choice");
    require(env.n_dec_dwrr > 0, "DWRR decisions");
    require(env.n_qshaper_block > 0, "a queue held back by its shaper");
  endtask
endclass : ita_sch_test_spdwrr
