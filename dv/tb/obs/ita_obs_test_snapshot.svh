// ita_obs_test_snapshot: the atomic snapshot of the chapter "Observability unit" (Snapshot,
// TBL_OBS_CTRL). Rounds of events on the eleven classes and dequeues for the histogram, in
// most rounds on every class in every cycle (some with hot entries, so that accesses claim
// slots and leave deferred events older than the snapshot); in each round a few live reads
// with clear, then a snapshot request (a write of TBL_OBS_CTRL entry 0 or a pulse on
// i_snap_req, alternately), then snapshot reads of random entries of all seven counter
// tables under the same load, each equal to the model's total at the snapshot cycle (less
// the clears before it), and live reads between them that keep counting; right before each
// request a read under load whose deferred event (any entry of its bank's events around its
// issue cycle) is then read as a snapshot; in some rounds a
// second request a few cycles later replaces the first. COUNT and TS after each request;
// the answer to the request write (COPY_BUSY 1, the previous COUNT and TS). Then, quiet:
// COPY_BUSY falls, every entry of every counter table read as snapshot and live (exact),
// the snapshot unchanged by clears after it, 260 requests in a row (COUNT modulo 256). Then
// a reset: a request during the init sweep is ignored, snapshot reads are zero and COUNT and
// TS are 0 again; one more loaded round after it.
//   +rounds=N
class ita_obs_test_snapshot extends ita_obs_test_bank_base;
  int unsigned rounds = 12;
  int unsigned n_susp = 0;  // snapshot reads of entries that may hold an old deferred event

  function new(virtual ita_tb_obs_if vif, int unsigned nports_all, int unsigned nq);
    super.new(vif, nports_all, nq);
    name = "snapshot";
    void'($value$plusargs("rounds=%d", rounds));
  endfunction

  task automatic rand_live();
    int t;
    t = $urandom % 7;
    live(CNT_TBL[t], cnt_index(t), ($urandom % 3) == 0);
  endtask

  task automatic rand_snap_read();
    int t;
    t = $urandom % 7;
    snap_read(CNT_TBL[t], cnt_index(t));
  endtask

  // A snapshot read with clear, and a write with SNAP set: err in the cycle after the request.
  task automatic snap_refused();
    ta_rsp_t a;
    longint c0;
    longint c1;
    int t;
    t = $urandom % 7;
    acc(CNT_TBL[t], cnt_index(t) | (1 << 16), 1'b1, 1'b0, '0, a, c0, c1);
    check(c1 - c0 == 1 && a.err && a.rdata == '0, $sformatf(
          "snapshot read with clear of table %h: err %0b in cycle %0d", CNT_TBL[t], a.err, c1 - c0
          ));
    acc(CNT_TBL[t], cnt_index(t) | (1 << 16), 1'b0, 1'b1, '1, a, c0, c1);
    check(c1 - c0 == 1 && a.err && a.rdata == '0, $sformatf(
          "write with SNAP of table %h: err %0b in cycle %0d", CNT_TBL[t], a.err, c1 - c0));
  endtask

  task automatic loaded_round(int r);
    case (r % 4)
      0: set_all(100, 0);
      1: set_rand();
      2: set_all(100, 100);
      default: set_all(100, 30);
    endcase
    gen_on = 1'b1;
    repeat (100 + $urandom % 300) nedge();
    for (int i = 0; i < 4; i++) rand_live();
    // A read under load right before the request: the entry whose event it deferred (one of
    // the suspects) holds a deferred event older than the snapshot; read those entries.
    begin
      int t;
      tentry_t s[$];
      t = 1 + $urandom % 6;
      live(CNT_TBL[t], cnt_index(t), 1'b0);
      s = last_susp;
      if (r % 2) snap_by_write();
      else snap_by_pulse();
      foreach (s[k]) snap_read(s[k].tbl, s[k].index);
      n_susp += s.size();
    end
    if (r % 3 == 0) begin
      // A second request before the copy has finished replaces the first.
      for (int i = 0; i < 3; i++) rand_snap_read();
      repeat ($urandom % 40) nedge();
      if (r % 2) snap_by_pulse();
      else snap_by_write();
    end
    for (int i = 0; i < 40; i++) begin
      if ($urandom % 3 != 0) rand_snap_read();
      else rand_live();
    end
    ctrl_check(-1);
    snap_refused();
  endtask

  // Every entry of every counter table: snapshot, then live exact (clear at random), then
  // the snapshot again, unchanged by the clears.
  task automatic quiet_all();
    int unsigned ix[$];
    gen_on = 1'b0;
    repeat (20) nedge();
    // The background copy takes the idle cycles: one entry per cycle in each bank, the
    // deepest bank nq x 8 entries.
    repeat (nq * 8 + 50) nedge();
    ctrl_check(0);
    for (int t = 0; t < 7; t++) begin
      all_index(t, ix);
      foreach (ix[k]) snap_read(CNT_TBL[t], ix[k]);
      foreach (ix[k]) exact(CNT_TBL[t], ix[k], 1'($urandom));
      foreach (ix[k]) snap_read(CNT_TBL[t], ix[k]);
    end
  endtask

  virtual task body();
    ts_base = $urandom;
    wait_init();
    // Before the first snapshot: zero, COUNT 0, TS 0, COPY_BUSY 0
    ctrl_check(0);
    gen_on = 1'b1;
    set_all(100, 30);
    repeat (200) nedge();
    for (int t = 0; t < 7; t++) snap_read(CNT_TBL[t], cnt_index(t));
    for (int r = 0; r < int'(rounds); r++) loaded_round(r);
    quiet_all();
    // 260 requests, one every other cycle, no events: COUNT modulo 256, the last one holds
    for (int i = 0; i < 260; i++) begin
      snap_by_pulse();
    end
    repeat (nq * 8 + 50) nedge();
    ctrl_check(0);
    for (int t = 0; t < 7; t++) begin
      for (int i = 0; i < 5; i++) begin
        int unsigned x;
        x = cnt_index(t);
        snap_read(CNT_TBL[t], x);
        exact(CNT_TBL[t], x, 1'b0);
      end
    end
    // Reset: a request during the init sweep is ignored
    unit_reset();
    repeat (3) nedge();
    check(!vif.init_done, "init sweep not running after the reset");
    vif.snap_req = 1'b1;
    nedge();
    vif.snap_req = 1'b0;
    wait_init(1'b0);
    ctrl_check(0);
    for (int t = 0; t < 7; t++) snap_read(CNT_TBL[t], cnt_index(t));
    loaded_round(1);
    quiet_all();
    $display("snapshot: %0d snapshot reads of entries with a possible old deferred event", n_susp);
    check(n_snap_rd > 200 && n_cls_evt[5] > 1000 && n_deq > 1000 && n_bulk_max > 10,
          "too few snapshot reads, ingress drops, dequeues or full bulk events");
  endtask
endclass : ita_obs_test_snapshot
