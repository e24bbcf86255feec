// ita_sch_test_tables: configuration and state read back by table access under traffic:
// random legal writes of both configuration tables (membership, weights, quantum_shift,
// overhead, shapers on and off, rates and bursts) mixed with reads of configuration and state
// entries, one access every few cycles, under random and backlogged traffic. Every response
// against the model of the cycle the request was in (the snapshot rule of section Tables),
// every decision against the model, including the writes' hazards of section Hazards.
class ita_sch_test_tables extends ita_sch_test_base;
  function new(ita_sch_env env);
    super.new("tables", env);
  endfunction

  task body();
    env.disp.fast = 1'b0;
    random_load(5, 25);
    env.hold_rate = 100;
    for (int g = 0; g < TQ; g += 3) env.fill[g] = 3;
    for (longint k = 0; k < cycles; k++) begin
      if ($urandom_range(0, 3) == 0 && env.ta_q.size() == 0) begin
        if ($urandom_range(0, 3) == 0) random_write(1'b1);
        else random_read();
      end
      env.tick();
    end
    require(env.n_ta > cycles / 10, "table accesses answered");
    require(env.n_hold_block > 0, "a ready port held by the dequeue hold");
  endtask
endclass : ita_sch_test_tables
