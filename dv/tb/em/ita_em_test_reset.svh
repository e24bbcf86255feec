// ita_em_test_reset: reset under traffic, +resets times. Each round fills part of the table,
// turns on hardware learning and aging (visit every 3 cycles, age-out interrupt) and runs
// lookups every cycle from random ingress ports with table access in progress (learn events,
// learn re-checks, aging visits and table-access requests in flight), then asserts reset in a
// random cycle for 1 to 20 cycles; every second round resets again (1 to 5 cycles) in the
// middle of the init sweep, after a random part of it. Checked: no result from a lookup the
// reset caught and none during the init sweep, o_init_done low in reset and raised after the
// specification's sweep length counted from the last release, no answer to a request from
// before the reset, no maintenance event or interrupt in reset or during the sweep; of two
// table-access requests given during the sweep, a write and then a second write (in rounds
// with a mid-sweep reset a bucket read) that replaces it, only the second is answered, after
// the sweep, and the second write is in the table or the read returns zero; the
// configuration table reads back its reset value (learning and aging off); then every key
// written or learned before the reset misses and the locations written before read back zero
// with a clear hit bit.
class ita_em_test_reset extends ita_em_test_base;
  int unsigned resets = 3;
  int unsigned n_mid_sweep = 0;

  function new(ita_em_env env);
    super.new("reset", env);
    void'($value$plusargs("resets=%d", resets));
  endfunction

  task body();
    em_key_t old_keys[$];
    int unsigned old_loc[$];
    for (int unsigned r = 0; r < resets; r++) begin
      int unsigned run;
      int unsigned tbl;
      int unsigned idx;
      int unsigned misses_before;
      int unsigned hits_before;
      ita_em_ta_op wa;
      ita_em_ta_op wb;
      em_entry_t   ea;
      em_entry_t   eb;
      env.lkp_enable = 1'b1;
      env.lkp_pct = 100;
      fill((nb > 64) ? 600 : 40, 1'b0, 8);
      cfg_write(1, 1'b1, 1'b1, 0, 3, 0);
      old_keys.delete();
      old_loc.delete();
      // Traffic with table access, learning and aging in progress, then reset.
      run = $urandom_range(20, 200);
      for (int unsigned c = 0; c < run; c++) begin
        if (env.ta_idle()) begin
          rand_loc(tbl, idx);
          if ($urandom_range(0, 1)) void'(ta_read(tbl, idx));
          else void'(ta_write(tbl, idx, mk_entry(env.pool[$urandom_range(0, env.pool.size()-1)])));
        end
        env.tick();
      end
      // Keys and locations as they stand (learned ones included) when reset comes.
      for (int unsigned i = 0; i < 8 * nb + ncam; i++) begin
        if (env.model.ent[i].valid) begin
          old_keys.push_back(env.model.ent[i].key);
          old_loc.push_back(i);
        end
      end
      env.rst_req = 1'b1;
      env.ticks($urandom_range(1, 20));
      env.rst_req = 1'b0;
      env.tick();
      // Every second round: reset again in the middle of the init sweep.
      if (r % 2 == 1) begin
        env.ticks($urandom_range(1, env.init_n - 12));
        if (env.init_now) env.error("reset: init sweep over before the mid-sweep reset");
        env.rst_req = 1'b1;
        env.ticks($urandom_range(1, 5));
        env.rst_req = 1'b0;
        env.tick();
        n_mid_sweep++;
      end
      // Two writes during the sweep: the second replaces the first.
      env.ticks($urandom_range(1, (4 * nb > 40) ? 20 : 8));
      ea = mk_entry(env.rand_key());
      eb = mk_entry(env.rand_key());
      wa = new(1'b1, TBL_EM_BUCKET0, 4 * env.model.bucket(0, ea.key), '0);
      wa.wdata[75:0] = ea;
      // Rounds with a mid-sweep reset replace the write by a bucket read held through the
      // sweep (answered after it, with the cleared entry).
      if (r % 2 == 1) begin
        wb = new(1'b0, TBL_EM_BUCKET1, $urandom_range(0, 4 * nb - 1), '0);
      end else begin
        wb = new(1'b1, TBL_EM_CAM, ncam - 1, '0);
        wb.wdata[75:0] = eb;
      end
      wa.replace_delay = 2;
      wa.next_op = wb;
      if (env.init_now) env.error("reset: init sweep already over, test cannot write during it");
      env.ta_push(wa);
      env.wait_init();
      env.wait_ta();
      require(!wa.done, "the replaced write of the sweep was answered");
      require(wb.done && wb.rsp_cyc >= 0, "the request of the sweep was not answered");
      if (!wb.wr && wb.done && wb.rdata !== '0)
        env.error("reset: read held through the sweep not zero");
      env.tick();
      begin
        int unsigned sw;
        int unsigned fl;
        cfg_read(sw, fl);
        require(sw == 0 && fl == 0, "AGE_SWEEPS or LQ_FILL not zero after reset");
      end
      // After the sweep: the old contents are gone.
      env.lkp_enable = 1'b1;
      env.pool.delete();
      env.focus = old_keys;
      env.focus_pct = 100;
      env.focus_near_pct = 0;
      misses_before = env.n_kind[KEY_FOCUS][0];
      hits_before = env.n_kind[KEY_FOCUS][1];
      env.ticks(200);
      env.focus.delete();
      env.focus_pct = 0;
      require(env.n_kind[KEY_FOCUS][0] - misses_before > 150,
              "old keys not looked up after the reset");
      require(env.n_kind[KEY_FOCUS][1] == hits_before, "a key from before the reset hit");
      for (int i = 0; i < 24 && i < old_loc.size(); i++) begin
        int unsigned f;
        f = old_loc[$urandom_range(0, old_loc.size()-1)];
        if (f >= 8 * nb) read_wait(2, f - 8 * nb);
        else read_wait(f / (4 * nb), f % (4 * nb));
      end
      read_wait(2, ncam - 1);
      read_wait(0, 4 * env.model.bucket(0, ea.key));
    end
    require(env.n_resets == resets + 1 + n_mid_sweep, "not every reset was applied");
    require(n_mid_sweep == resets / 2, "mid-sweep resets not all applied");
  endtask
endclass : ita_em_test_reset
