// ita_obs_test_random: random event streams on every source (phases of density up to one
// event per cycle per source, hot entries so that back-to-back events on one entry are
// common, both drop sources in one cycle) while random table accesses read and read-and-clear
// the counters, with errors (index out of range, writes) and unowned table ids; a request
// that replaces one in progress (the answer with the new tag must be right; answers with the
// old tag are ignored); a reset in the middle of the run (counters zero again after the
// sweep, a read issued during the sweep waits for it); the exact final check of every entry.
//   +accesses=N
class ita_obs_test_random extends ita_obs_test_base;
  int unsigned accesses = 1500;

  function new(virtual ita_tb_obs_if vif, int unsigned nports_all, int unsigned nq);
    super.new(vif, nports_all, nq);
    name = "random";
    void'($value$plusargs("accesses=%d", accesses));
  endfunction

  // A read replaced by a new request a few cycles after it left (no clear on the replaced
  // one: whether its clear would have taken effect is not defined).
  task automatic replace_access();
    ta_req_t r;
    int t;
    int lat;
    t = $urandom % 3;
    tag = tag + 4'd1;
    r = '0;
    r.vld = 1'b1;
    r.tag = tag;
    r.table_id = table_id_e'(TBL_ID[t]);
    r.index = 20'(rand_index(t));
    nedge();
    vif.ta_req = r;
    nedge();
    vif.ta_req = '0;
    repeat ($urandom % 12) nedge();
    t = $urandom % 3;
    access (t, rand_index(t), 1'($urandom), 1'b0, 1'b0, 8'h00, lat);
  endtask

  virtual task body();
    int lat;
    wait_init();
    evt_on = 1'b1;
    phases_on = 1'b1;
    for (int i = 0; i < accesses; i++) begin
      if (i == accesses / 2) begin
        // Reset in the middle: events stop, the engine is reset, counters restart at zero;
        // a read issued during the sweep is answered after it.
        evt_on = 1'b0;
        repeat (10) nedge();
        vif.rst_n = 1'b0;
        repeat (5) nedge();
        vif.rst_n = 1'b1;
        m.zero();
        access (1, rand_index(1), 1'b0, 1'b0, 1'b0, 8'h00, lat);
        check(vif.init_done, "an access during the sweep was answered before its end");
        wait_init();
        evt_on = 1'b1;
      end
      if ($urandom % 50 == 0) replace_access();
      else rand_access();
      repeat ($urandom % 8) nedge();
    end
    phases_on = 1'b0;
    final_check();
    check(n_both_drop > 100 && n_b2b_same > 1000,
          "too few same-cycle drops or back-to-back events");
  endtask
endclass : ita_obs_test_random
