// ita_sch_test_smoke: the reset configuration (every queue in the strict-priority group,
// every shaper off, weight 1, quantum_shift 4) read back from every entry, then random
// arrivals on every queue of every port: strict priority per port, round robin over the
// ports, each decision checked against the model.
class ita_sch_test_smoke extends ita_sch_test_base;
  function new(ita_sch_env env);
    super.new("smoke", env);
  endfunction

  task body();
    read_everything();
    env.disp.fast = 1'b0;
    random_load(5, 25);
    for (longint k = 0; k < cycles; k++) begin
      if (k % 97 == 0) random_read();
      env.tick();
    end
    require(env.n_dec > 100, "decisions were made");
  endtask
endclass : ita_sch_test_smoke
