// ita_obs_test_starve: an event on every source in every cycle for longer than the default
// TA_TIMEOUT (4096 cycles), and three accesses to one bank during it. The chapter "Interfaces
// between units" (Table-access bus) states that the owning unit serves an access in an idle
// slot or, after a bounded wait, claims one; each access must therefore be answered within
// 4096 cycles, or the control unit answers it with a timeout.
class ita_obs_test_starve extends ita_obs_test_base;
  function new(virtual ita_tb_obs_if vif, int unsigned nports_all, int unsigned nq);
    super.new(vif, nports_all, nq);
    name = "starve";
  endfunction

  virtual task body();
    int lat;
    wait_init();
    foreach (dens[s]) dens[s] = 100;
    evt_on = 1'b1;
    lat_limit = 4096;
    repeat (50) nedge();
    for (int i = 0; i < 3; i++) begin
      access (0, 0, 1'b0, 1'b0, 1'b0, 8'h00, lat);
      check(lat >= 0 && lat <= 4096, $sformatf(
            "access %0d under an unbroken burst: %0d cycles", i, lat));
    end
    final_check();
  endtask
endclass : ita_obs_test_starve
