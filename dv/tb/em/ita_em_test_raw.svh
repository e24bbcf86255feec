// ita_em_test_raw: writes against lookups in flight (the ordering rule of the specification
// chapter "Exact-match engine", and the requirements' corner case of a learn or CPU write to
// the entry being looked up in the same cycle).
//
// Each trial aims at one target: a full bucket of table 0, a full bucket of table 1, or the
// CAM. Lookups run every cycle, both keys drawn mostly from the target's keys (the keys in
// it, the keys about to be written, near misses of them), so every write to the target lands
// at every cycle offset of some lookup's flight. Over the trial, table-access writes go back to
// back (one outstanding, the next after the response) on the target's ways: invalidation,
// replacement by another key of the bucket, a new destination, a duplicate in a lower way, in
// the other table or in the CAM, and restores. Table-access reads of the target's ways are
// mixed in. Part of the trials run with o_ta_stall ignored (deaf), to see the stall repeated
// every 16 cycles. In the second half of the trials hardware learning is on and the source
// lookups come from random ingress ports: the learn engine moves dynamic entries of the
// target and inserts the misses, so learn writes and table-access writes meet the same
// lookups. The model decides every result; the coverage of ita_em_env counts, per writer,
// table and execution offset -1..+5 from the lookup (table-access request offset -2..+4),
// the lookups whose result that write changed; the test requires each table-access count.
class ita_em_test_raw extends ita_em_test_base;
  int unsigned trials = 400;

  function new(ita_em_env env);
    super.new("raw", env);
    void'($value$plusargs("trials=%d", trials));
  endfunction

  // One random change of location (tbl, idx) of the target, from the target's key set.
  function em_entry_t new_value(int unsigned tbl, int unsigned idx, em_key_t keys[$]);
    em_entry_t e;
    e = env.model.ent[env.model.flat(tbl, idx)];
    case ($urandom_range(
        0, 5
    ))
      0: e.valid = 1'b0;
      1: begin
        e = mk_entry(keys[$urandom_range(0, keys.size()-1)]);
      end
      2: begin
        e.valid = 1'b1;
        e.dest = rand_dest();
        e.is_static = 1'($urandom);
      end
      3: e.valid = !e.valid;
      default: e = mk_entry(keys[$urandom_range(0, keys.size()-1)]);
    endcase
    return e;
  endfunction

  task trial(int unsigned tgt);
    int unsigned b;
    int unsigned len;
    int unsigned first;
    int unsigned cnt;
    em_key_t keys[$];
    int unsigned t_other;
    // Target and its key set.
    keys.delete();
    if (tgt < 2) begin
      b = $urandom_range(0, nb - 1);
      for (int unsigned w = 0; w < 4; w++) begin
        if (!env.model.ent[env.model.flat(tgt, 4*b+w)].valid) begin
          em_key_t k;
          do k = key_for_bucket(tgt, b); while (installed(k));
          write_wait(tgt, 4 * b + w, mk_entry(k));
        end
        keys.push_back(env.model.ent[env.model.flat(tgt, 4*b+w)].key);
      end
      for (int i = 0; i < 3; i++) keys.push_back(key_for_bucket(tgt, b));
      first = 4 * b;
      cnt   = 4;
    end else begin
      for (int unsigned s = 0; s < ncam; s++)
      keys.push_back(env.model.ent[env.model.flat(2, s)].key);
      for (int i = 0; i < 2; i++) keys.push_back(env.rand_key());
      first = 0;
      cnt   = ncam;
    end
    env.focus = keys;
    env.focus_pct = 85;
    env.focus_near_pct = 15;
    len = $urandom_range(30, 70);
    for (int unsigned c = 0; c < len; c++) begin
      int unsigned idx;
      int unsigned r;
      // Table access: the next request as soon as the previous one is answered.
      if (env.ta_idle()) begin
        idx = first + $urandom_range(0, cnt - 1);
        r   = $urandom_range(0, 9);
        if (r < 3) begin
          void'(ta_read(tgt, idx));
        end else if (r < 9) begin
          void'(ta_write(tgt, idx, new_value(tgt, idx, keys)));
        end else begin
          // A key of the target written into the other table's bucket or into the CAM, so
          // that priority decides the result.
          em_key_t   k;
          em_entry_t e;
          k = keys[$urandom_range(0, keys.size()-1)];
          e = mk_entry(k);
          t_other = (tgt == 2) ? $urandom_range(0, 1) : ((tgt == 0) ? 1 : 2);
          if (t_other == 2) void'(ta_write(2, $urandom_range(0, ncam - 1), e));
          else void'(ta_write(t_other, 4 * env.model.bucket(t_other, k) + $urandom_range(0, 3), e));
        end
      end
      env.tick();
    end
    env.deaf = 1'b0;
    env.wait_ta();
  endtask

  task body();
    env.lkp_enable = 1'b1;
    env.lkp_pct = 100;
    // Near capacity: a full table on Lab-min; on the Edge-switch a quarter of the buckets'
    // ways and a full CAM (the trials fill each target bucket before using it).
    if (nb <= 64) begin
      fill(8 * nb, 1'b1, 0);
    end else begin
      fill(2 * nb, 1'b0, 0);
      for (int unsigned s = 0; s < ncam; s++) begin
        if (!env.model.ent[env.model.flat(2, s)].valid) write_wait(2, s, mk_entry(env.rand_key()));
      end
    end
    // First half: table access only (the stall and read timing checked exactly); second
    // half with hardware learning on: source lookups from random ingress ports move dynamic
    // entries and insert the misses, so the learn engine writes the buckets being looked up.
    for (int unsigned i = 0; i < trials; i++) begin
      if (i == trials / 2) cfg_write(1, 0, 0);
      env.deaf = ($urandom_range(0, 9) == 0);
      trial(i % 3);
    end
    cfg_write(0, 0, 0);
    env.deaf = 1'b0;
    env.focus.delete();
    env.focus_pct = 0;
    // Required for table-access writes; the learn engine's writes in the second half are
    // compared like every write but their offsets are left to chance here (the engine picks
    // its cycles and serves the queue in order): the run learn requires them.
    for (int s = 0; s < 1; s++) begin
      for (int t = 0; t < 3; t++) begin
        for (int e = 0; e < 7; e++) begin
          require(env.cov[s][t][e] >= 3, $sformatf(
                  "fewer than 3 lookups changed by a %s write to %s at execution offset %0d",
                  s == 0 ? "table-access" : "learn-engine",
                  t == 2 ? "the CAM" : (t == 0 ? "table 0" : "table 1"),
                  e - 1
                  ));
        end
      end
    end
    require(env.n_stall_repeat > 0, "o_ta_stall never repeated for a read left waiting");
    require(env.n_mnt_writes > 0, "no learn-engine write in the second half");
  endtask
endclass : ita_em_test_raw
