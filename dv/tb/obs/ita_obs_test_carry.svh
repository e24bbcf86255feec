// ita_obs_test_carry: 64-bit counting across the carries of the 32-bit halves. The test
// writes start values just below 2**32 and 2**64 into some entries of every bank (straight
// into the RAM wrappers' arrays, after the init sweep and before any event; the model adds
// the same values), then runs back-to-back events on those entries and reads with and
// without clear; every count is checked as in the random test, the final check is exact.
class ita_obs_test_carry extends ita_obs_test_base;
  function new(virtual ita_tb_obs_if vif, int unsigned nports_all, int unsigned nq);
    super.new(vif, nports_all, nq);
    name = "carry";
  endfunction

  virtual task body();
    int lat;
    wait_init();
    repeat (5) nedge();
    for (int s = 0; s < 7; s++) begin
      for (int k = 0; k < 2; k++) begin
        longint unsigned p;
        longint unsigned b;
        int idx;
        idx = (k == 0) ? 0 : m.depth[s] - 1;
        p   = (k == 0) ? 64'h0000_0000_FFFF_FFF0 : 64'hFFFF_FFFF_FFFF_FFF8;
        b   = (k == 0) ? 64'h0000_0000_FFFF_0000 : 64'hFFFF_FFFF_FFFF_8000;
        preload_ram(s, idx, {b, p});
        m.preload(s, idx, p, b, vif.cyc);
        hot_idx[s][k] = idx;
      end
      hot[s]  = 1'b1;
      dens[s] = 100;
    end
    evt_on = 1'b1;
    for (int i = 0; i < 200; i++) begin
      // Bursts of one event per cycle, with gaps (an access to a bank under an unbroken
      // burst waits for its end: chapter "Known limitations")
      if (i % 4 == 0) foreach (dens[s]) dens[s] = 100;
      if (i % 4 == 2) foreach (dens[s]) dens[s] = 60;
      access (i % 3,
              (i % 3 == 0) ? {$urandom % 2, 4'(($urandom % 2) ? 0 : nports_all - 1)} :
             (i % 3 == 1) ? {2'($urandom % 3), 7'(($urandom % 2) ? 0 : nq - 1)} :
             (($urandom % 2) ? 0 : 31),
              ($urandom % 4) == 0, 1'b0, 1'b0, 8'h00, lat);
      repeat ($urandom % 20) nedge();
    end
    final_check();
  endtask

  // The bench top writes the value into the RAM array of the bank (hierarchical reference).
  task automatic preload_ram(int s, int idx, logic [127:0] v);
    nedge();
    vif.pre_vld  = 1'b1;
    vif.pre_bank = s;
    vif.pre_idx  = idx;
    vif.pre_val  = v;
    nedge();
    vif.pre_vld = 1'b0;
  endtask
endclass : ita_obs_test_carry
