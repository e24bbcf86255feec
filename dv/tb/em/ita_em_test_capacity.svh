// ita_em_test_capacity: the table filled to capacity through table access while lookups run
// at one packet per cycle (destination and source key every cycle, o_ta_stall honoured):
// random keys placed as a learn engine would (bucket h0, else bucket h1, else the CAM), then
// keys aimed at every way still free, so every way and CAM slot ends valid. Then +ops random
// operations at full table (replace a key in its bucket, change a destination, invalidate and
// refill, writes with a bad destination, reads), and a read-back of every location (entry
// and hit bit) against the model, the first part still at full lookup rate. Between them,
// 2,000 cycles of back-to-back lookups at the full table without table access.
class ita_em_test_capacity extends ita_em_test_base;
  int unsigned ops = 3000;

  function new(ita_em_env env);
    super.new("capacity", env);
    void'($value$plusargs("ops=%d", ops));
  endfunction

  task churn_one();
    int unsigned tbl;
    int unsigned idx;
    em_entry_t e;
    em_key_t k;
    rand_loc(tbl, idx);
    e = env.model.ent[env.model.flat(tbl, idx)];
    case ($urandom_range(
        0, 9
    ))
      0, 1: begin  // another key of the same bucket (or any key in the CAM)
        do k = (tbl == 2) ? env.rand_key() : key_for_bucket(tbl, idx / 4); while (installed(k));
        void'(ta_write(tbl, idx, mk_entry(k)));
      end
      2: begin  // same key, new destination and static flag
        e.dest = rand_dest();
        e.is_static = 1'($urandom);
        void'(ta_write(tbl, idx, e));
      end
      3: begin  // invalidate, look the key up for a while, then write it back
        em_entry_t o;
        o = e;
        e.valid = 1'b0;
        void'(ta_write(tbl, idx, e));
        env.wait_ta();
        env.ticks($urandom_range(0, 12));
        void'(ta_write(tbl, idx, o));
      end
      4: begin  // a valid entry with a bad destination: error, nothing written
        e.valid = 1'b1;
        e.dest  = bad_dest();
        void'(ta_write(tbl, idx, e));
      end
      default: void'(ta_read(tbl, idx));
    endcase
    env.wait_ta();
  endtask

  task body();
    int unsigned rk;
    int unsigned full;
    env.lkp_enable = 1'b1;
    env.lkp_pct = 100;
    env.pool_pct = 65;
    env.near_pct = 25;
    // Random keys: about the table size, so that buckets overflow into table 1 and the CAM.
    rk = 9 * (8 * nb + ncam) / 10;
    fill(rk, 1'b1, 16);
    full = env.model.nvalid[0] + env.model.nvalid[1] + env.model.nvalid[2];
    $display("capacity: filled %0d of %0d entries (%0d random keys: %0d to table 1 with %s", full,
             8 * nb + ncam, rk, n_fill_t1_full0,
             $sformatf("bucket h0 full, %0d to the CAM with both full, %0d with no place)",
                       n_fill_cam, n_fill_fail));
    require(
        env.model.nvalid[0] == 4 * nb && env.model.nvalid[1] == 4 * nb &&
            env.model.nvalid[2] == ncam,
        "table not full after the fill");
    require(n_fill_t1_full0 > 0, "no key went to table 1 for a full bucket");
    require(n_fill_cam > 0, "no key went to the CAM for two full buckets");
    // Keys of a full table that have no place: looked up as misses.
    for (int i = 0; i < 64; i++) env.focus.push_back(env.rand_key());
    env.focus_pct = 10;
    for (int unsigned i = 0; i < ops; i++) churn_one();
    env.focus.delete();
    env.focus_pct = 0;
    // Sustained rate at full table: 2,000 cycles of one lookup pair per cycle, no table
    // access, keys mostly installed ones (every result compared at EM_LATENCY).
    env.wait_ta();
    begin
      int unsigned r0;
      int unsigned c0;
      r0 = env.run_max;
      env.run_max = 0;
      c0 = env.n_checked;
      require(
          env.model.nvalid[0] == 4 * nb && env.model.nvalid[1] == 4 * nb &&
              env.model.nvalid[2] == ncam,
          "table not full before the sustained phase");
      env.ticks(2000);
      env.drain();
      require(env.run_max >= 2000, $sformatf(
              "longest run of back-to-back lookups at full table %0d, expected 2000", env.run_max));
      require(env.n_checked - c0 >= 2000,
              "fewer than 2000 lookups compared in the sustained phase");
      if (r0 > env.run_max) env.run_max = r0;
    end
    // Read-back of every location, the first 300 reads at full lookup rate.
    for (int unsigned t = 0; t < 3; t++) begin
      for (int unsigned i = 0; i < env.model.depth(t); i++) begin
        if (env.n_reads > 300) env.lkp_pct = 60;
        void'(ta_read(t, i));
        env.wait_ta();
      end
    end
    require(env.n_stalls > 0, "no o_ta_stall under full-rate lookups");
    require(env.n_reads_full > 100, "fewer than 100 reads waited behind lookups");
    require(env.n_reads_hit1 > 0 && env.n_reads_hit0 > 0, "hit bits not seen both set and clear");
    for (int w = 0; w < 2; w++) begin
      for (int t = 0; t < 3; t++) begin
        require(env.n_hit_where[w][t] > 50, $sformatf(
                "fewer than 50 %s hits in table %0d", w == 0 ? "destination" : "source", t));
      end
    end
    require(
        env.n_kind[KEY_NEAR_VID][0] > 100 && env.n_kind[KEY_NEAR_BIT][0] > 100 &&
            env.n_kind[KEY_RANDOM][0] > 100,
        "too few near-miss or random lookups");
  endtask
endclass : ita_em_test_capacity
