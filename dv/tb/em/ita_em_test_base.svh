// ita_em_test_base: base of the EM tests: start-up (reset, init sweep), entry and request
// helpers, keys aimed at a given bucket, table fill near capacity, and the common end of a
// run (drain, report, requirements).
virtual class ita_em_test_base;
  ita_em_env   env;
  string       name;
  int unsigned nb;
  int unsigned ncam;
  int unsigned bw;
  // Keys aimed at a bucket: the hashes are XOR trees of the key bits (zero initial remainder,
  // no final XOR), so h(upper | low) = h(upper) ^ h(low). For each table, the 65,536 values of
  // mac[15:0] sorted by the bucket they alone hash to (low_ord), with the start of each
  // bucket's run (low_start).
  int unsigned low_ord0  [];
  int unsigned low_ord1  [];
  int unsigned low_start0[];
  int unsigned low_start1[];
  bit          low_ready     = 1'b0;

  function new(string name, ita_em_env env);
    this.name = name;
    this.env = env;
    nb = env.nb;
    ncam = env.ncam;
    bw = env.model.bw;
  endfunction

  pure virtual task body();

  task run();
    start();
    body();
    env.drain();
    env.report();
  endtask

  task start();
    env.do_reset(8);
    env.wait_init();
    env.tick();
  endtask

  function void require(bit cond, string what);
    if (!cond) env.error({name, ": requirement not met: ", what});
  endfunction

  // ---------------------------------------------------------------------------------------
  // Entries and destinations
  // ---------------------------------------------------------------------------------------
  function em_dest_t rand_dest();
    em_dest_t d;
    int unsigned r;
    r = $urandom_range(0, 9);
    d.index = GROUP_W'($urandom);
    if (r < 5) begin
      d.kind  = EMD_PORT;
      d.index = GROUP_W'($urandom_range(0, env.nports));
    end else if (r < 8) begin
      d.kind  = EMD_GROUP;
      d.index = GROUP_W'($urandom_range(0, env.ngroups - 1));
    end else if (r < 9) begin
      d.kind = EMD_DISCARD;
    end else begin
      d.kind = EMD_TRAP;
    end
    return d;
  endfunction

  // A destination the resolver cannot act on (written only through table access: error).
  // When every 10-bit group index is below the group count (Edge-switch: 1,024 groups) only a
  // port can be out of range.
  function bit bad_group_exists();
    return env.ngroups < (1 << GROUP_W);
  endfunction

  function em_dest_t bad_dest();
    em_dest_t d;
    if ($urandom_range(0, 1) == 0 || !bad_group_exists()) begin
      d.kind  = EMD_PORT;
      d.index = GROUP_W'($urandom_range(env.nports + 1, (1 << GROUP_W) - 1));
    end else begin
      d.kind  = EMD_GROUP;
      d.index = GROUP_W'($urandom_range(env.ngroups, (1 << GROUP_W) - 1));
    end
    return d;
  endfunction

  function em_entry_t mk_entry(em_key_t k, bit valid = 1'b1);
    em_entry_t e;
    e.valid = valid;
    e.is_static = 1'($urandom);
    e.mirror = 1'($urandom);
    e.copy_cpu = 1'($urandom);
    e.key = k;
    e.dest = rand_dest();
    return e;
  endfunction

  // The entry as the engine stores it: of dest.index only the low bits that a port id or a
  // group index needs (chapter "Table access", entry layout); the bits above read 0.
  function em_entry_t stored(em_entry_t e);
    e.dest.index &= GROUP_W'((1 << env.model.dest_idx_bits()) - 1);
    return e;
  endfunction

  function table_id_e tid(int unsigned tbl);
    case (tbl)
      0: return TBL_EM_BUCKET0;
      1: return TBL_EM_BUCKET1;
      default: return TBL_EM_CAM;
    endcase
  endfunction

  // A table-access write of an entry; the reserved bits and bit 127 carry random values,
  // which the engine must ignore.
  function ita_em_ta_op ta_write(int unsigned tbl, int unsigned idx, em_entry_t e);
    ita_em_ta_op op;
    logic [127:0] d;
    d = {$urandom, $urandom, $urandom, $urandom};
    d[75:0] = e;
    op = new(1'b1, tid(tbl), idx, d);
    env.ta_push(op);
    return op;
  endfunction

  function ita_em_ta_op ta_read(int unsigned tbl, int unsigned idx);
    ita_em_ta_op op;
    op = new(1'b0, tid(tbl), idx, 128'($urandom));
    env.ta_push(op);
    return op;
  endfunction

  task write_wait(int unsigned tbl, int unsigned idx, em_entry_t e);
    void'(ta_write(tbl, idx, e));
    env.wait_ta();
  endtask

  task read_wait(int unsigned tbl, int unsigned idx);
    void'(ta_read(tbl, idx));
    env.wait_ta();
  endtask

  // A TBL_EM_CFG write (chapter "Configuration table"), waited for.
  task cfg_write(int unsigned mode, bit age_en, bit age_ntf, int unsigned gap = 0,
                 int unsigned period = 0, int unsigned ntf = 0);
    ita_em_ta_op op;
    logic [127:0] d;
    int unsigned lp;
    d = '0;
    d[127:112] = 16'($urandom);  // read-only fields: ignored on a write
    d[103:96] = 8'($urandom);
    d[1:0] = 2'(mode);
    d[2] = age_en;
    d[3] = age_ntf;
    d[31:16] = 16'(gap);
    d[63:32] = 32'(period);
    d[71:64] = 8'(ntf);
    op = new(1'b1, TBL_EM_CFG, 0, d);
    // The chapter does not say in which cycle of a lookup's flight the learn mode is taken
    // (stage S or the admission a cycle later): no learn-enabled lookup is in flight around
    // a configuration write.
    lp = env.learn_pct;
    env.learn_pct = 0;
    env.ticks(8);
    env.ta_push(op);
    env.wait_ta();
    env.ticks(8);
    env.learn_pct = lp;
    if (!op.done || op.rsp_err) env.error({name, ": TBL_EM_CFG write not acknowledged"});
  endtask

  // A TBL_EM_CFG read; returns AGE_SWEEPS.
  task cfg_read(output int unsigned sweeps, output int unsigned fill);
    ita_em_ta_op op;
    op = new(1'b0, TBL_EM_CFG, 0, '0);
    env.ta_push(op);
    env.wait_ta();
    sweeps = op.rdata[127:112];
    fill   = op.rdata[103:96];
    if (!op.done) env.error({name, ": TBL_EM_CFG read not answered"});
  endtask

  // A learn-queue read (pops the head); its data is checked by the env five cycles later.
  task lq_read(output ita_em_ta_op op);
    op = new(1'b0, TBL_EM_LEARNQ, 0, '0);
    env.ta_push(op);
    env.wait_ta();
    env.ticks(6);
  endtask

  // ---------------------------------------------------------------------------------------
  // Keys
  // ---------------------------------------------------------------------------------------
  function void build_low();
    int unsigned cnt[];
    int unsigned b;
    em_key_t k;
    low_ord0   = new[65536];
    low_ord1   = new[65536];
    low_start0 = new[nb + 1];
    low_start1 = new[nb + 1];
    for (int unsigned t = 0; t < 2; t++) begin
      int unsigned bk[];
      bk  = new[65536];
      cnt = new[nb + 1];
      foreach (cnt[i]) cnt[i] = 0;
      for (int unsigned v = 0; v < 65536; v++) begin
        k = '0;
        k.mac[15:0] = 16'(v);
        b = env.model.bucket(t, k);
        bk[v] = b;
        cnt[b+1]++;
      end
      for (int unsigned i = 1; i <= nb; i++) cnt[i] += cnt[i-1];
      if (t == 0) foreach (cnt[i]) low_start0[i] = cnt[i];
      else foreach (cnt[i]) low_start1[i] = cnt[i];
      for (int unsigned v = 0; v < 65536; v++) begin
        if (t == 0) low_ord0[cnt[bk[v]]] = v;
        else low_ord1[cnt[bk[v]]] = v;
        cnt[bk[v]]++;
      end
    end
    low_ready = 1'b1;
  endfunction

  // A random key that hashes to bucket b of table tbl (checked against the hash itself).
  function em_key_t key_for_bucket(int unsigned tbl, int unsigned b);
    em_key_t k;
    int unsigned hb;
    int unsigned lo;
    int unsigned hi;
    if (!low_ready) build_low();
    for (int tries = 0; tries < 8; tries++) begin
      k = env.rand_key();
      k.mac[15:0] = '0;
      hb = env.model.bucket(tbl, k) ^ b;
      lo = (tbl == 0) ? low_start0[hb] : low_start1[hb];
      hi = (tbl == 0) ? low_start0[hb+1] : low_start1[hb+1];
      if (hi > lo) begin
        k.mac[15:0] = 16
            '((tbl == 0) ? low_ord0[$urandom_range(lo, hi-1)] : low_ord1[$urandom_range(lo, hi-1)]);
        if (env.model.bucket(tbl, k) == b) return k;
        env.error("testbench: key_for_bucket produced a key of another bucket");
      end
    end
    // Fallback: random search (not expected).
    for (int tries = 0; tries < 1_000_000; tries++) begin
      k = env.rand_key();
      if (env.model.bucket(tbl, k) == b) return k;
    end
    env.error("testbench: no key found for a bucket");
    return k;
  endfunction

  // Key present now in the model (any table)?
  function bit installed(em_key_t k);
    em_result_t r;
    r = env.model.lookup_at(k, env.n + 100);
    return r.hit;
  endfunction

  function int free_way(int unsigned tbl, int unsigned b);
    int unsigned w0;
    w0 = $urandom_range(0, 3);
    for (int unsigned i = 0; i < 4; i++) begin
      int unsigned w;
      w = (w0 + i) & 3;
      if (!env.model.ent[env.model.flat(tbl, 4*b+w)].valid) return int'(w);
    end
    return -1;
  endfunction

  function int free_slot();
    for (int unsigned s = 0; s < ncam; s++) begin
      if (!env.model.ent[env.model.flat(2, s)].valid) return int'(s);
    end
    return -1;
  endfunction

  // Where a new key goes as a learn engine would put it: bucket h0 of table 0, else bucket h1
  // of table 1, else the CAM; -1 when all three are full. Returns table and index.
  function bit place(em_key_t k, output int unsigned tbl, output int unsigned idx);
    int w;
    int unsigned b;
    for (int unsigned t = 0; t < 2; t++) begin
      b = env.model.bucket(t, k);
      w = free_way(t, b);
      if (w >= 0) begin
        tbl = t;
        idx = 4 * b + w;
        return 1'b1;
      end
    end
    w = free_slot();
    if (w >= 0) begin
      tbl = 2;
      idx = w;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Fill the table through table access while lookups run: random keys placed as a learn
  // engine would (so table 1 and the CAM take what a full bucket cannot), then keys aimed at
  // every bucket way still free, so that every way and every CAM slot ends valid. A read of a
  // random location follows every read_every writes (0: none).
  int unsigned n_fill_t1_full0 = 0;  // keys that went to table 1 because bucket h0 was full
  int unsigned n_fill_cam = 0;  // keys that went to the CAM because both buckets were full
  int unsigned n_fill_fail = 0;  // keys with both buckets and the CAM full

  task fill(int unsigned random_keys, bit complete, int unsigned read_every);
    int unsigned tbl;
    int unsigned idx;
    int unsigned nw;
    em_key_t k;
    nw = 0;
    for (int unsigned i = 0; i < random_keys; i++) begin
      k = env.rand_key();
      if (installed(k)) continue;
      if (place(k, tbl, idx)) begin
        if (tbl == 1) n_fill_t1_full0++;
        if (tbl == 2) n_fill_cam++;
        write_wait(tbl, idx, mk_entry(k));
        nw++;
        if (read_every > 0 && nw % read_every == 0) read_random();
      end else begin
        n_fill_fail++;
      end
    end
    if (!complete) return;
    for (int unsigned t = 0; t < 2; t++) begin
      for (int unsigned b = 0; b < nb; b++) begin
        for (int unsigned w = 0; w < 4; w++) begin
          if (env.model.ent[env.model.flat(t, 4*b+w)].valid) continue;
          do k = key_for_bucket(t, b); while (installed(k));
          write_wait(t, 4 * b + w, mk_entry(k));
          nw++;
          if (read_every > 0 && nw % read_every == 0) read_random();
        end
      end
    end
    for (int unsigned s = 0; s < ncam; s++) begin
      if (env.model.ent[env.model.flat(2, s)].valid) continue;
      do k = env.rand_key(); while (installed(k));
      write_wait(2, s, mk_entry(k));
    end
  endtask

  function void rand_loc(output int unsigned tbl, output int unsigned idx);
    tbl = ($urandom_range(0, 9) == 0) ? 2 : $urandom_range(0, 1);
    idx = $urandom_range(0, env.model.depth(tbl) - 1);
  endfunction

  task read_random();
    int unsigned tbl;
    int unsigned idx;
    rand_loc(tbl, idx);
    read_wait(tbl, idx);
  endtask
endclass : ita_em_test_base
