// ita_em_test_mnt: the maintenance ports that the later learning and aging engines will use
// (specification chapter "Exact-match engine", sections "Interfaces", "Table access" and
// "Ordering and read-after-write forwarding"), with lookups running: maintenance reads (data
// two cycles after the read is taken, the entry and its hit bit after every write executed
// before that cycle; ready only in a free read slot not taken by a table-access read; a read
// that waits raises o_ta_stall like a table-access read), maintenance hit-bit writes (ready
// low in a cycle where a lookup sets a hit bit) and maintenance entry writes, mixed with
// table-access writes and reads. Part of the operations aim at a few locations, so that reads
// meet hit-bit writes, lookup hit-bit sets and entry writes in neighbouring cycles. Phases:
// full-rate lookups (reads claim their slot by o_ta_stall), lookups in 70 % of the cycles,
// and full-rate lookups with the stall ignored for a while (the stall repeats every 16
// cycles). The model decides every read and lookup; ready of both ports is checked every
// cycle by ita_em_env.
class ita_em_test_mnt extends ita_em_test_base;
  int unsigned ops = 1500;
  int unsigned hot_tbl[$];
  int unsigned hot_idx[$];

  function new(ita_em_env env);
    super.new("mnt", env);
    void'($value$plusargs("ops=%d", ops));
  endfunction

  function void pick_loc(output int unsigned tbl, output int unsigned idx);
    if (hot_tbl.size() > 0 && $urandom_range(0, 99) < 50) begin
      int unsigned i;
      i   = $urandom_range(0, hot_tbl.size() - 1);
      tbl = hot_tbl[i];
      idx = hot_idx[i];
    end else begin
      rand_loc(tbl, idx);
    end
  endfunction

  task one_op();
    int unsigned tbl;
    int unsigned idx;
    int unsigned r;
    em_entry_t   e;
    pick_loc(tbl, idx);
    r = $urandom_range(0, 99);
    // At most one maintenance read and two hit-bit writes queued: under full-rate lookups a
    // read is taken only in the slot its stall claims.
    if (r < 30) begin
      if (env.mrd_q.size() == 0) env.mrd_push(em_tbl_e'(tbl), idx);
    end else if (r < 55) begin
      if (env.mhit_q.size() < 2) env.mhit_push(em_tbl_e'(tbl), idx, 1'($urandom));
    end else if (r < 75) begin
      // A learn write: a key of the location's bucket (or any key for the CAM), or the
      // entry as it is with a new destination.
      e = env.model.ent[env.model.flat(tbl, idx)];
      if (e.valid && $urandom_range(0, 1)) e.dest = rand_dest();
      else e = mk_entry((tbl == 2) ? env.rand_key() : key_for_bucket(tbl, idx / 4));
      mnt_write(tbl, idx, e);
    end else if (r < 88) begin
      if (env.ta_idle()) void'(ta_read(tbl, idx));
    end else begin
      if (env.ta_idle()) begin
        e = env.model.ent[env.model.flat(tbl, idx)];
        e.dest = rand_dest();
        void'(ta_write(tbl, idx, e));
      end
    end
    env.ticks($urandom_range(0, 4));
  endtask

  task body();
    int unsigned tbl;
    int unsigned idx;
    env.lkp_enable = 1'b1;
    env.lkp_pct = 100;
    env.mnt_pct = 100;
    env.pool_pct = 80;
    env.near_pct = 10;
    fill(4 * nb, 1'b0, 0);
    for (int unsigned s = 0; s < ncam; s++) begin
      if (!env.model.ent[env.model.flat(2, s)].valid) write_wait(2, s, mk_entry(env.rand_key()));
    end
    // Hot locations: valid entries whose keys the lookups draw often.
    for (int i = 0; i < 6; i++) begin
      do rand_loc(tbl, idx); while (!env.model.ent[env.model.flat(tbl, idx)].valid);
      hot_tbl.push_back(tbl);
      hot_idx.push_back(idx);
      env.focus.push_back(env.model.ent[env.model.flat(tbl, idx)].key);
    end
    env.focus_pct = 40;
    env.focus_near_pct = 0;
    // Full-rate lookups.
    for (int unsigned i = 0; i < ops; i++) one_op();
    env.wait_ta();
    env.wait_mnt();
    // Lookups in 70 % of the cycles: reads find free slots.
    env.lkp_pct = 70;
    for (int unsigned i = 0; i < ops / 2; i++) one_op();
    env.wait_ta();
    env.wait_mnt();
    // Full rate, stall ignored for 60 cycles with a maintenance read waiting.
    env.lkp_pct = 100;
    for (int i = 0; i < 4; i++) begin
      pick_loc(tbl, idx);
      env.deaf = 1'b1;
      env.mrd_push(em_tbl_e'(tbl), idx);
      env.ticks(60);
      env.deaf = 1'b0;
      env.wait_mnt();
    end
    env.focus.delete();
    env.focus_pct = 0;
    require(env.n_mrd >= ops / 10, $sformatf("only %0d maintenance reads", env.n_mrd));
    require(env.n_mrd_waited > 20, "fewer than 20 maintenance reads waited for a slot");
    require(env.n_mrd_stalls > 10, "fewer than 10 o_ta_stall pulses for maintenance reads");
    require(env.n_stall_repeat > 4, "o_ta_stall not repeated for an ignored maintenance read");
    require(env.n_mrd_hit1 > 10 && env.n_mrd_hit1 < env.n_mrd,
            "maintenance reads did not see hit bits both set and clear");
    require(env.n_mhit >= ops / 5, $sformatf("only %0d maintenance hit-bit writes", env.n_mhit));
    require(env.n_mhit_held > 10, "fewer than 10 hit-bit writes waited for ready");
    require(env.n_mnt_writes > ops / 10, "too few maintenance entry writes");
    require(env.n_reads > 50, "too few table-access reads");
  endtask
endclass : ita_em_test_mnt
