// ita_obs_test_sweep_events: events during the counter sweep after a reset (chapter
// "Observability unit", Init; and the integration chapter, "Resets": frames that arrive
// before init done are dropped and counted, so their events reach the unit while its banks
// still sweep). Events on all eleven classes of evt_bus_t (ingress drops as bulk events of 1
// to 127 frames) and dequeue responses for the histogram bank, every class in every cycle,
// from the cycle after the bench releases the reset, through the sweep (total queues x 8
// cycles) and 200 cycles past o_init_done; then, without events, every entry of every counter
// table (TBL_OBS_PORT_CNT to TBL_OBS_HIST) read and compared exactly with the bench's model
// (ita_obs_bank_model: every event counted once, in the bank of its class, with its packets
// and bytes). Then +rounds=N times (default 2) a reset applied under events: events keep
// coming up to the reset, none while it is held (5 cycles), and again from the first cycle
// after the release (the first sweep cycle), at every density in the first round and at
// random densities per class with hot entries in the later ones; the model restarts from zero
// at the release (the sweep clears every entry), and every entry is again read exactly after
// the sweep. Each sweep must have seen events of every class and dequeues.
//   +rounds=N
class ita_obs_test_sweep_events extends ita_obs_test_bank_base;
  int unsigned rounds = 2;
  int unsigned n_sweep_evt[NCLS];  // events driven while o_init_done was low, per class
  int unsigned n_sweep_deq = 0;

  function new(virtual ita_tb_obs_if vif, int unsigned nports_all, int unsigned nq);
    super.new(vif, nports_all, nq);
    name = "sweep_events";
    void'($value$plusargs("rounds=%d", rounds));
    foreach (n_sweep_evt[c]) n_sweep_evt[c] = 0;
  endfunction

  // Events go on while the sweep runs; counts the events driven before o_init_done rose.
  task automatic through_sweep(string what);
    int unsigned e0[NCLS];
    int unsigned d0;
    longint c0;
    string s;
    e0 = n_cls_evt;
    d0 = n_deq;
    c0 = vif.cyc;
    check(!vif.init_done, $sformatf("%s: init sweep not running after the reset", what));
    while (!vif.init_done) begin
      nedge();
      if (vif.cyc - c0 > 4000) begin
        error($sformatf("%s: o_init_done did not rise", what));
        return;
      end
    end
    // The events of the cycle in which o_init_done is first seen high are not in the sweep.
    s = "";
    foreach (n_sweep_evt[c]) begin
      int unsigned n;
      n = n_cls_evt[c] - e0[c];
      n = (n > 0) ? n - 1 : 0;
      n_sweep_evt[c] += n;
      s = {s, $sformatf(" %0d", n)};
      check(n > 0, $sformatf("%s: no event of class %0d during the sweep", what, c));
    end
    n_sweep_deq += (n_deq - d0 > 0) ? n_deq - d0 - 1 : 0;
    check(n_deq - d0 > 1, $sformatf("%s: no dequeue during the sweep", what));
    $display("%s: %s: sweep of %0d cycles; events per class in it:%s; %0d dequeues", name, what,
             vif.cyc - c0, s, n_deq - d0 - 1);
  endtask

  // No events, then every entry of every counter table exactly.
  task automatic read_all(string what);
    int unsigned ix [$];
    int unsigned e0;
    gen_on = 1'b0;
    repeat (40) nedge();
    e0 = errors;
    for (int t = 0; t < 7; t++) begin
      all_index(t, ix);
      foreach (ix[k]) exact(CNT_TBL[t], ix[k], 1'b0);
    end
    $display("%s: %s: every counter entry read, %0d mismatches", name, what, errors - e0);
  endtask

  // A reset while events come: the reset falls and rises on a falling clock edge before the
  // generator draws that cycle's events, so no event is driven while it is low and the
  // events of the release cycle reach the first sweep cycle.
  task automatic reset_under_events();
    @(negedge vif.clk);
    vif.rst_n = 1'b0;
    repeat (5) @(negedge vif.clk);
    vif.rst_n = 1'b1;
    bm.zero();
    snap_valid = 1'b0;
    snap_cyc   = -1;
    snap_clr_p.delete();
    snap_clr_b.delete();
    snap_count = 0;
    snap_ts    = 32'd0;
  endtask

  virtual task body();
    ts_base = $urandom;
    // The bench released the reset in this cycle: events from the next one on
    set_all(100, 30);
    gen_on = 1'b1;
    through_sweep("after the first reset");
    repeat (200) nedge();
    read_all("after the first reset");
    for (int r = 0; r < int'(rounds); r++) begin
      string what;
      what = $sformatf("reset %0d under events", r + 1);
      if (r == 0) set_all(100, 30);
      else begin
        set_rand();
        foreach (cdens[c]) if (cdens[c] == 0) cdens[c] = 50;
        if (deq_dens == 0) deq_dens = 50;
      end
      gen_on = 1'b1;
      repeat (100 + $urandom % 200) nedge();
      reset_under_events();
      through_sweep(what);
      repeat (200) nedge();
      read_all(what);
    end
    begin
      string s;
      s = "";
      foreach (n_sweep_evt[c]) s = {s, $sformatf(" %0d", n_sweep_evt[c])};
      $display("%s: events offered during the sweeps, per class:%s; %0d dequeues", name, s,
               n_sweep_deq);
    end
  endtask
endclass : ita_obs_test_sweep_events
