// ita_sch_test_credits: the dispatcher's descriptor slots as the limit: transmitters stopped
// for random periods (a MAC that takes no beats keeps its slots), random extra delay before a
// slot is loaded, backlogged queues: no decision without a credit, no response finding no
// free slot, decisions resume with each credit return (2 cycles from the pulse).
class ita_sch_test_credits extends ita_sch_test_base;
  longint hold_until[NP];

  function new(ita_sch_env env);
    super.new("credits", env);
  endfunction

  task body();
    env.disp.fast   = 1'b0;
    env.disp.jitter = 3;
    for (int g = 0; g < TQ; g++) begin
      env.fill[g] = 2;
      env.len_kind[g] = 1;
    end
    for (int p = 0; p < NP; p++) hold_until[p] = 0;
    for (longint k = 0; k < cycles; k++) begin
      for (int p = 0; p < NP; p++) begin
        if (env.n >= hold_until[p]) begin
          env.disp.stall[p] = ($urandom_range(0, 2) == 0);
          hold_until[p] = env.n + $urandom_range(1, 600);
        end
      end
      if (k % 151 == 0) random_read();
      env.tick();
    end
    require(env.n_credit_block > 0, "a port with data held for lack of a credit");
  endtask
endclass : ita_sch_test_credits
