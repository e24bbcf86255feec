// ita_em_test_order: directed sweep of the ordering rule of the specification chapter
// "Exact-match engine", section "Ordering and read-after-write forwarding": a lookup
// presented in cycle t returns the result for the table as it stands after every write
// executed in cycle t + 2 or earlier, and no write executed later (a table-access write
// executes the cycle after its request while no maintenance slot is in flight; learning and
// aging stay off here).
//
// Each case places one lookup in cycle t (the other cycles carry random lookups of the same
// keys, so the pipeline is full around it) and one write to the target, which is a full
// bucket of table 0 or table 1 or the full CAM, executed at offset e = -1 .. +6 from t: by
// table access (request at t + e - 1, so request offsets -2 .. +5 cover 0 .. EM_LATENCY).
// The learn engine's writes come in cycles the engine picks, not the bench: their offsets are
// covered statistically by the runs raw and learn, not here.
// Kinds of write, to way (slot) w of the target:
//   insert      another key's entry replaced by the looked-up key K;
//   invalidate  K's entry made invalid;
//   dest        K's entry given a new destination and static flag;
//   lower       K in way w, K written into a lower way w' (which wins);
//   replace     K's entry replaced by another key K2 of the same bucket (K2 is the other
//               lookup of the pair, destination or source at random).
// With "backup", K also sits in a lower-priority place (table 1 for a table 0 target, the
// CAM for a table 1 target), which the result falls back to. Pair cases write one location
// twice, at offsets e1 < e2 by table access, at least four cycles apart (one request
// outstanding at a time), so pairs at t+1 and t+2 are not placed here (the run learn counts
// lookups changed by writes in both cycles).
// The expectation of every case is written here from the rule above, not by the model (which
// also checks every lookup); the actual execution cycles are taken from what the bench did.
class ita_em_test_order extends ita_em_test_base;
  localparam int unsigned K_INSERT = 0;
  localparam int unsigned K_INVALIDATE = 1;
  localparam int unsigned K_DEST = 2;
  localparam int unsigned K_LOWER = 3;
  localparam int unsigned K_REPLACE = 4;
  localparam int unsigned NKINDS = 5;
  localparam int E_MIN = -1;
  localparam int E_MAX = 6;

  int unsigned n_cases = 0;
  int unsigned n_seen = 0;  // cases whose lookup had to return the write's result
  int unsigned n_not_seen = 0;
  int unsigned n_pairs = 0;
  int unsigned cov_e[2][3][E_MAX-E_MIN+1];  // [TA/MNT][target][execution offset]
  int unsigned cov_pair[3][E_MAX-E_MIN+1][E_MAX-E_MIN+1];
  // Locations written by the current case, invalidated after it.
  int unsigned used_tbl[$];
  int unsigned used_idx[$];

  function new(ita_em_env env);
    super.new("order", env);
    foreach (cov_e[i, j, k]) cov_e[i][j][k] = 0;
    foreach (cov_pair[i, j, k]) cov_pair[i][j][k] = 0;
  endfunction

  function string wr_name(bit wr_ta);
    string s;
    s = wr_ta ? "table-access" : "other";
    return s;
  endfunction

  function em_result_t hit_res(em_entry_t e, int unsigned where, int unsigned loc);
    em_result_t r;
    r.hit = 1'b1;
    r.dest = stored(e).dest;
    r.is_static = e.is_static;
    r.mirror = e.mirror;
    r.copy_cpu = e.copy_cpu;
    r.where = 2'(where);
    r.loc = 16'(loc);
    return r;
  endfunction

  // The result of a lookup of key k when location (tbl, idx) holds e and nothing of higher
  // priority holds k; fallback is the result without that location.
  function em_result_t res_of(em_key_t k, em_entry_t e, int unsigned tbl, int unsigned idx,
                              em_result_t fallback);
    if (e.valid && e.key == k) return hit_res(e, tbl, idx);
    return fallback;
  endfunction

  task setup_write(int unsigned tbl, int unsigned idx, em_entry_t e);
    write_wait(tbl, idx, e);
    used_tbl.push_back(tbl);
    used_idx.push_back(idx);
  endtask

  task cleanup();
    em_entry_t z;
    while (used_tbl.size() > 0) begin
      z = mk_entry(env.rand_key(), 1'b0);
      write_wait(used_tbl.pop_front(), used_idx.pop_front(), z);
    end
    // Empty again: every entry invalid.
    for (int unsigned i = 0; i < 8 * nb + ncam; i++) begin
      if (env.model.ent[i].valid) begin
        env.error($sformatf("order: testbench left location %0d valid after a case", i));
        break;
      end
    end
  endtask

  // Another key of the target (same bucket for a table; any key for the CAM), distinct from
  // the keys in ks.
  function em_key_t other_key(int unsigned tgt, int unsigned b, em_key_t ks[$]);
    em_key_t k;
    bit dup;
    do begin
      k   = (tgt == 2) ? env.rand_key() : key_for_bucket(tgt, b);
      dup = 1'b0;
      foreach (ks[i]) if (ks[i] == k) dup = 1'b1;
    end while (dup);
    return k;
  endfunction

  // Fill every way of the target except those in skip with other keys.
  task fill_target(int unsigned tgt, int unsigned b, int unsigned skip[$], ref em_key_t ks[$]);
    int unsigned n;
    n = (tgt == 2) ? ncam : 4;
    for (int unsigned w = 0; w < n; w++) begin
      bit sk;
      em_key_t k;
      sk = 1'b0;
      foreach (skip[i]) if (skip[i] == w) sk = 1'b1;
      if (sk) continue;
      k = other_key(tgt, b, ks);
      ks.push_back(k);
      setup_write(tgt, (tgt == 2) ? w : 4 * b + w, mk_entry(k));
    end
  endtask

  // Issue one table-access write to (tbl, idx) executed at t + e.
  task sched_write(bit wr_ta, int unsigned tbl, int unsigned idx, em_entry_t v, longint t, int e,
                   output ita_em_ta_op op);
    op = null;
    if (wr_ta) begin
      op = ta_write(tbl, idx, v);
      op.not_before = t + e - 1;
    end else begin
      env.error("order: testbench: only table-access writes can be placed");
    end
  endtask

  function void compare(string what, ita_em_lkp l, em_result_t ed, em_result_t es);
    if (!l.got) begin
      env.error($sformatf("order: %s: no result for the lookup of cycle %0d", what, l.cyc));
      return;
    end
    if (l.got_dst !== ed) begin
      env.error($sformatf(
                "order: %s: destination lookup got %s, expected %s",
                what,
                env.res_str(
                    l.got_dst
                ),
                env.res_str(
                    ed
                )
                ));
    end
    if (l.got_src !== es) begin
      env.error($sformatf(
                "order: %s: source lookup got %s, expected %s",
                what,
                env.res_str(
                    l.got_src
                ),
                env.res_str(
                    es
                )
                ));
    end
  endfunction

  // Run the cycles of a case: lookup at t, writes around it, results out by t + 4; the
  // random lookups of the other cycles draw from the case's keys.
  task run_to(longint t, int last_e);
    longint stop;
    stop = t + ((last_e > 4) ? last_e : 4) + 3;
    while (env.n < stop) env.tick();
    env.wait_ta();
    env.ticks(2);
  endtask

  task one_case(int unsigned tgt, bit wr_ta, int e, int unsigned kind, bit backup);
    int unsigned b;
    int unsigned w;
    int unsigned w2;
    int unsigned idx;
    int unsigned idx2;
    int unsigned nw;
    int unsigned skip[$];
    em_key_t ks[$];
    em_key_t k;
    em_key_t k2;
    em_entry_t e0;
    em_entry_t e1;
    em_entry_t eb;
    em_result_t rb;  // K's result from the backup place alone
    em_result_t bd;  // before and after, destination and source key
    em_result_t ad;
    em_result_t bs;
    em_result_t as_;
    bit swap;
    longint t;
    longint x;
    ita_em_ta_op op;
    string what;
    nw = (tgt == 2) ? ncam : 4;
    b = (tgt == 2) ? 0 : $urandom_range(0, nb - 1);
    w = (kind == K_LOWER) ? $urandom_range(1, nw - 1) : $urandom_range(0, nw - 1);
    w2 = (kind == K_LOWER) ? $urandom_range(0, w - 1) : w;
    idx = (tgt == 2) ? w : 4 * b + w;
    idx2 = (tgt == 2) ? w2 : 4 * b + w2;
    ks.delete();
    k = other_key(tgt, b, ks);
    ks.push_back(k);
    k2 = other_key(tgt, b, ks);
    ks.push_back(k2);
    e0 = mk_entry(k);
    // Backup copy of K in the next table of lower priority.
    rb = '0;
    if (backup && tgt < 2) begin
      eb = mk_entry(k);
      if (tgt == 0) begin
        int unsigned bi;
        bi = 4 * env.model.bucket(1, k) + $urandom_range(0, 3);
        setup_write(1, bi, eb);
        rb = hit_res(eb, 1, bi);
      end else begin
        int unsigned s;
        s = $urandom_range(0, ncam - 1);
        setup_write(2, s, eb);
        rb = hit_res(eb, 2, s);
      end
    end
    // The target: full, K in way w (insert: another key there).
    skip.delete();
    skip.push_back(w);
    fill_target(tgt, b, skip, ks);
    if (kind == K_INSERT) setup_write(tgt, idx, mk_entry(other_key(tgt, b, ks)));
    else setup_write(tgt, idx, e0);
    // The write and the results before and after it.
    swap = (kind == K_REPLACE) && $urandom_range(0, 1);
    bd   = (kind == K_INSERT) ? rb : hit_res(e0, tgt, idx);
    bs   = (kind == K_REPLACE) ? em_result_t'('0) : bd;
    case (kind)
      K_INSERT: begin
        e1  = mk_entry(k);
        ad  = hit_res(e1, tgt, idx);
        as_ = ad;
      end
      K_INVALIDATE: begin
        e1 = e0;
        e1.valid = 1'b0;
        e1.dest = rand_dest();
        ad = rb;
        as_ = ad;
      end
      K_DEST: begin
        e1 = e0;
        e1.dest = rand_dest();
        e1.is_static = !e0.is_static;
        ad = hit_res(e1, tgt, idx);
        as_ = ad;
      end
      K_LOWER: begin
        e1  = mk_entry(k);
        ad  = hit_res(e1, tgt, idx2);
        as_ = ad;
      end
      default: begin
        e1  = mk_entry(k2);
        ad  = rb;
        as_ = hit_res(e1, tgt, idx);
      end
    endcase
    // Run: lookup at t, the write at t + e.
    env.focus = ks;
    env.focus_pct = 100;
    env.focus_near_pct = 20;
    t = env.n + 8;
    begin
      ita_em_lkp l;
      em_result_t ed;
      em_result_t es;
      em_key_t dk;
      em_key_t sk;
      dk = swap ? k2 : k;
      sk = (kind == K_REPLACE && !swap) ? k2 : k;
      l  = env.present_at(t, dk, sk, 1'($urandom));
      sched_write(wr_ta, tgt, idx2, e1, t, e, op);
      run_to(t, e);
      if (op != null) x = op.req_cyc + 1;
      else x = -100;
      if (op != null && (op.req_cyc != t + e - 1 || !op.done || op.rsp_err)) begin
        env.error($sformatf(
                  "order: testbench: table-access write not requested in cycle %0d", t + e - 1));
      end
      if (x != t + e) begin
        env.error($sformatf("order: write executed in cycle %0d, placed for %0d", x, t + e));
      end
      if (x <= t + 2) begin
        ed = swap ? as_ : ad;
        es = swap ? ad : as_;
        n_seen++;
      end else begin
        ed = swap ? bs : bd;
        es = swap ? bd : bs;
        n_not_seen++;
      end
      what = $sformatf(
          "target %0d, %s write, kind %0d, offset %0d, backup %0b",
          tgt,
          wr_name(
              wr_ta
          ),
          kind,
          int'(x - t),
          backup
      );
      compare(what, l, ed, es);
      if (x - t >= E_MIN && x - t <= E_MAX) cov_e[wr_ta?0 : 1][tgt][int'(x-t)-E_MIN]++;
    end
    n_cases++;
    env.focus.delete();
    env.focus_pct = 0;
    cleanup();
  endtask

  // One location written twice, at t + e1 and t + e2 (e1 < e2).
  task pair_case(int unsigned tgt, int e1, int e2);
    int unsigned b;
    int unsigned w;
    int unsigned idx;
    int unsigned skip[$];
    em_key_t ks[$];
    em_key_t k;
    em_entry_t v[3];  // before, first write, second write
    em_result_t r[3];
    bit ta1;
    bit ta2;
    longint t;
    longint x1;
    longint x2;
    ita_em_ta_op op1;
    ita_em_ta_op op2;
    ita_em_lkp l;
    em_result_t ex;
    int unsigned last;
    skip.delete();
    b   = (tgt == 2) ? 0 : $urandom_range(0, nb - 1);
    w   = $urandom_range(0, ((tgt == 2) ? ncam : 4) - 1);
    idx = (tgt == 2) ? w : 4 * b + w;
    ks.delete();
    k = other_key(tgt, b, ks);
    ks.push_back(k);
    skip.push_back(w);
    fill_target(tgt, b, skip, ks);
    foreach (v[i]) begin
      v[i] = mk_entry(k, $urandom_range(0, 3) != 0);
      r[i] = res_of(k, v[i], tgt, idx, '0);
    end
    setup_write(tgt, idx, v[0]);
    // Two table-access writes are at least four cycles apart (one request outstanding, the
    // next after the response).
    ta1 = 1'b1;
    ta2 = 1'b1;
    env.focus = ks;
    env.focus_pct = 100;
    env.focus_near_pct = 20;
    t = env.n + 8;
    l = env.present_at(t, k, k, 1'($urandom));
    sched_write(ta1, tgt, idx, v[1], t, e1, op1);
    sched_write(ta2, tgt, idx, v[2], t, e2, op2);
    run_to(t, e2);
    x1 = op1.req_cyc + 1;
    x2 = op2.req_cyc + 1;
    if (x1 != t + e1 || x2 != t + e2) begin
      env.error($sformatf(
                "order: pair writes executed at offsets %0d and %0d, placed for %0d %s",
                int'(x1 - t),
                int'(x2 - t),
                e1,
                $sformatf(
                    "and %0d", e2
                )
                ));
    end
    last = 0;
    if (x1 <= t + 2) last = 1;
    if (x2 <= t + 2) last = 2;
    ex = r[last];
    compare($sformatf(
            "pair target %0d, %s at %0d then %s at %0d", tgt, wr_name(ta1), e1, wr_name(ta2), e2),
            l, ex, ex);
    cov_pair[tgt][e1-E_MIN][e2-E_MIN]++;
    n_pairs++;
    env.focus.delete();
    env.focus_pct = 0;
    cleanup();
  endtask

  task body();
    env.lkp_enable = 1'b1;
    env.lkp_pct = 100;
    for (int unsigned tgt = 0; tgt < 3; tgt++) begin
      for (int unsigned wr = 0; wr < 1; wr++) begin
        for (int e = E_MIN; e <= E_MAX; e++) begin
          for (int unsigned kind = 0; kind < NKINDS; kind++) begin
            one_case(tgt, wr == 0, e, kind, (tgt < 2) && $urandom_range(0, 1));
          end
        end
      end
    end
    for (int unsigned tgt = 0; tgt < 3; tgt++) begin
      for (int e1 = E_MIN; e1 <= 4; e1++) begin
        for (int e2 = e1 + 4; e2 <= 5; e2++) pair_case(tgt, e1, e2);
      end
    end
    $display("order: %0d single-write cases (%0d seen by the lookup, %0d not), %0d pair cases",
             n_cases, n_seen, n_not_seen, n_pairs);
    for (int s = 0; s < 1; s++) begin
      for (int t = 0; t < 3; t++) begin
        for (int e = E_MIN; e <= E_MAX; e++) begin
          require(cov_e[s][t][e-E_MIN] == NKINDS, $sformatf(
                  "%s writes to target %0d at execution offset %0d: %0d cases, expected %0d",
                  "table-access",
                  t,
                  e,
                  cov_e[s][t][e-E_MIN],
                  NKINDS
                  ));
        end
      end
    end
    require(n_pairs == 3 * 6, "not every pair case ran");
    require(env.n_directed == n_cases + n_pairs, "a directed lookup was not presented");
  endtask
endclass : ita_em_test_order
