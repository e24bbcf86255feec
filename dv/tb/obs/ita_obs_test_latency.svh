// ita_obs_test_latency: the access latencies of the chapter "Observability unit: counter
// engine": with no events, the answer in cycle 8 after the request pulse (cycle 0) for every
// table (error answers in between, answered but not timed here); with an event on every
// source in every cycle, a first access answered within CLAIM_WAIT + 10
// cycles (26) once its bank's event buffer is empty; the counts stay exact throughout.
class ita_obs_test_latency extends ita_obs_test_base;
  function new(virtual ita_tb_obs_if vif, int unsigned nports_all, int unsigned nq);
    super.new(vif, nports_all, nq);
    name = "latency";
  endfunction

  virtual task body();
    int lat;
    wait_init();
    // Some counts first
    evt_on = 1'b1;
    phase(90);
    repeat (500) nedge();
    evt_on = 1'b0;
    repeat (10) nedge();
    // Quiet: every table, 8 cycles (error answers are timed by the test err_latency)
    for (int i = 0; i < 30; i++) begin
      int t;
      t = i % 3;
      access (t, rand_index(t), 1'($urandom), 1'b0, 1'b0, 8'h00, lat);
      check(lat == 8, $sformatf("quiet access to table %0d answered in cycle %0d, not 8", t, lat));
      access (t, bad_index(t), 1'b0, 1'b0, 1'b1, 8'h00, lat);
      access (t, rand_index(t), 1'b0, 1'b1, 1'b1, 8'h00, lat);
    end
    // Full load: every source, every cycle; the first access after a gap of each bank
    for (int i = 0; i < 20; i++) begin
      int t;
      foreach (dens[s]) dens[s] = 100;
      foreach (hot[s]) hot[s] = 1'($urandom);
      evt_on = 1'b1;
      repeat (30) nedge();
      t = i % 3;
      access (t, rand_index(t), 1'($urandom), 1'b0, 1'b0, 8'h00, lat);
      check(lat <= 26, $sformatf("access under full load answered in cycle %0d, above 26", lat));
      evt_on = 1'b0;
      repeat (5) nedge();
    end
    final_check();
  endtask
endclass : ita_obs_test_latency
