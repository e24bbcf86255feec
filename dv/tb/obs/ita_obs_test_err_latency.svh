// ita_obs_test_err_latency: the timing of error answers in the chapter "Observability unit"
// (Access rules): a write, or an index outside the layout or range, is
// answered with err = 1 and rdata = 0 the cycle after the request (the request pulse is cycle
// 0, as for the 8-cycle answer of a read), for every table, with and without events, and
// also when it replaces a read still in progress (a read without clear, sent 0 to 9 cycles
// before it). A request for a table id the engine does not own gets no answer.
class ita_obs_test_err_latency extends ita_obs_test_base;
  function new(virtual ita_tb_obs_if vif, int unsigned nports_all, int unsigned nq);
    super.new(vif, nports_all, nq);
    name = "err_latency";
  endfunction

  virtual task body();
    int lat;
    lat_limit = 200;
    wait_init();
    for (int i = 0; i < 60; i++) begin
      int t;
      t = i % 3;
      evt_on = (i >= 30);
      if (i == 30) phase(100);
      if (i % 2 == 1) begin
        // A read left in progress, replaced by the erroneous request below
        ta_req_t r;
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
        repeat ($urandom % 9) nedge();
      end
      access (t, bad_index(t), 1'($urandom), 1'b0, 1'b1, 8'h00, lat);
      check(lat == 1, $sformatf("answer to an index out of range in cycle %0d, not 1", lat));
      access (t, rand_index(t), 1'($urandom), 1'b1, 1'b1, 8'h00, lat);
      check(lat == 1, $sformatf("answer to a write in cycle %0d, not 1", lat));
      access (t, rand_index(t), 1'b0, 1'b0, 1'b0, 8'hA0 + 8'($urandom % 80), lat);
      check(lat < 0, "an unowned table id was answered");
    end
    final_check();
  endtask
endclass : ita_obs_test_err_latency
