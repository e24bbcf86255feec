// ita_em_env: cycle engine of the EM testbench. It drives ita_em (lookups, table access as
// CTL, maintenance writes, reset), samples every output once per cycle and checks it against
// ita_em_model and the rules of the specification chapter "Exact-match engine".
//
// Timing: tick() waits for the falling clock edge of cycle n, reads the outputs of cycle n
// (registered, or combinational from state only) and drives the inputs of cycle n, which the
// engine samples at the next rising edge. With that numbering (chapter "Pipeline and
// latency", "Ordering and read-after-write forwarding", "Table access"):
//   lookup presented in n            -> o_res_vld and results in n + 4;
//   table-access write requested in r -> executed in r + 1, answered in r + 3;
//   CAM read requested in r          -> served in r + 1, answered in r + 3;
//   bucket read requested in r       -> served in the first c >= r + 1 whose stage R holds no
//                                       lookup (no lookup presented in c - 1), answered c + 2;
//   maintenance write taken in n     -> executed in n;
//   source hit of the lookup in t    -> hit bit set in t + 3 (stage S);
//   lookup in t sees the writes executed up to t + 2; a read served in c those up to c - 1.
// The bench honours o_ta_stall: a pulse seen in cycle n leaves the lookup slot of cycle
// n + stall_delay idle (unless `deaf` is set, to see the repeated stall).
class ita_em_env;
  virtual ita_tb_em_if vif;
  ita_em_model model;
  int unsigned nb;
  int unsigned ncam;
  int unsigned nports;
  int unsigned ngroups;
  int unsigned init_n;

  longint n = 0;  // current cycle
  int unsigned errors = 0;

  // Reset and init sweep
  bit rst_req = 1'b1;
  bit rst_prev = 1'b0;
  bit have_reset = 1'b0;
  longint rst_start = -1;
  longint rst_release = -1;
  bit init_seen = 1'b0;  // o_init_done has risen since the last reset
  bit init_now = 1'b0;  // o_init_done in this cycle
  int unsigned n_resets = 0;
  int unsigned init_cycles_last = 0;

  // Lookups
  ita_em_lkp lk[$];
  ita_em_lkp dir_lk[longint];  // lookups a test placed in a given cycle
  int unsigned n_directed = 0;
  int unsigned run_cur = 0;  // lookups in consecutive cycles up to now
  int unsigned run_max = 0;  // longest such run
  bit lkp_enable = 1'b0;
  int unsigned lkp_pct = 100;
  int unsigned learn_pct = 85;
  em_key_t focus[$];  // keys a test aims at (both lookups)
  em_key_t sfocus[$];  // if not empty: the source lookup's keys instead
  int unsigned focus_pct = 0;
  int unsigned focus_near_pct = 20;  // of focus draws: a near miss of the key
  em_key_t pool[$];
  int unsigned pool_max = 8192;
  int unsigned pool_pct = 60;
  int unsigned near_pct = 25;  // rest: random keys

  // Stall handling
  int unsigned stall_delay = 3;
  bit deaf = 1'b0;
  bit idle_at[longint];
  longint last_stall = -100;
  longint op_last_stall = -1;
  int unsigned op_stalls = 0;
  bit op_nostall_reported = 1'b0;

  // Table access
  ita_em_ta_op ta_q[$];
  ita_em_ta_op ta_cur;
  ita_em_ta_op ta_replaced[$];
  ita_em_ta_op ta_dropped[$];
  longint ta_last_rsp = -10;
  logic [3:0] ta_tag = 4'h0;
  bit ta_wr_exec = 1'b0;  // an accepted table-access write executes now
  longint rdy_low_held[$];  // maintenance ready low while a held write waited

  // Maintenance writes
  mnt_op_t mnt_q[$];
  bit mnt_hold = 1'b0;
  longint mnt_taken[$];  // cycles maintenance writes were taken (executed); tests clear it
  int unsigned mnt_pct = 100;

  // Maintenance reads and hit-bit writes (the later learning and aging engines' ports)
  mnt_op_t mrd_q[$];  // reads: tbl and idx used
  bit mrd_hold = 1'b0;  // a read is offered and not yet taken
  longint mrd_start = -1;  // cycle the offered read was first presented
  bit mrd_wait_prev = 1'b0;  // offered and not taken in the previous cycle
  bit mrd_deaf = 1'b0;  // stalls were ignored while it waited
  int unsigned mrd_stalls = 0;
  longint mrd_last_stall = -1;
  bit mrd_nostall_reported = 1'b0;
  mnt_op_t mrd_fly[$];  // taken reads: not_before holds the cycle taken
  mnt_op_t mhit_q[$];  // hit-bit writes: e.valid holds the value written
  bit mhit_hold = 1'b0;
  int unsigned n_mrd = 0;
  int unsigned n_mrd_stalls = 0;
  int unsigned n_mrd_hit1 = 0;
  int unsigned n_mrd_waited = 0;
  int unsigned max_mrd_lat = 0;
  int unsigned n_mhit = 0;
  int unsigned n_mhit_held = 0;  // hit-bit writes that waited for ready

  // Statistics and coverage
  int unsigned n_lkp = 0;
  int unsigned n_checked = 0;
  int unsigned n_nocheck = 0;
  int unsigned n_hit_where[2][3];  // [dst/src][where]
  int unsigned n_kind[5][2];  // [key kind][miss/hit]
  int unsigned cov[2][3][7];  // [TA/MNT][table][exec offset + 1]
  int unsigned n_fwd_pair = 0;  // writes at t+1 and t+2 both changed one lookup
  int unsigned n_reads = 0;
  int unsigned n_reads_full = 0;  // bucket reads that waited behind lookups
  int unsigned n_reads_hit1 = 0;
  int unsigned n_reads_hit0 = 0;
  int unsigned n_read_same_wr = 0;  // served in the cycle a write hit that entry
  int unsigned n_writes = 0;
  int unsigned n_mnt_writes = 0;
  int unsigned n_err_rsp = 0;
  int unsigned n_replaced = 0;
  int unsigned n_stalls = 0;
  int unsigned n_stall_repeat = 0;
  int unsigned n_gaps = 0;
  int unsigned max_rd_lat = 0;
  int unsigned max_err_lat = 0;
  int unsigned n_hitsets = 0;

  function new(virtual ita_tb_em_if vif, int unsigned nb, int unsigned ncam, int unsigned nports,
               int unsigned ngroups);
    this.vif = vif;
    this.nb = nb;
    this.ncam = ncam;
    this.nports = nports;
    this.ngroups = ngroups;
    init_n = (4 * nb > ncam) ? 4 * nb : ncam;
    model = new(nb, ncam, nports, ngroups);
    ta_cur = null;
    foreach (cov[i, j, k]) cov[i][j][k] = 0;
    foreach (n_hit_where[i, j]) n_hit_where[i][j] = 0;
    foreach (n_kind[i, j]) n_kind[i][j] = 0;
  endfunction

  function void error(string s);
    errors++;
    if (errors <= 40) $display("ERROR: cycle %0d: %s", n, s);
    if (errors == 40) $display("ERROR: further errors not printed");
  endfunction

  // ---------------------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------------------
  function ita_em_lkp get_lk(longint c);
    for (int i = lk.size() - 1; i >= 0; i--) begin
      if (lk[i].cyc == c) return lk[i];
      if (lk[i].cyc < c) break;
    end
    return null;
  endfunction

  function em_key_t rand_key();
    em_key_t k;
    k.vid = vid_t'($urandom);
    k.mac = {16'($urandom), 32'($urandom)};
    return k;
  endfunction

  function em_key_t near_key(em_key_t k, output int unsigned kind);
    em_key_t r;
    r = k;
    if ($urandom_range(0, 1) == 0) begin
      kind  = KEY_NEAR_VID;
      r.vid = k.vid ^ vid_t'($urandom_range(1, 4095));
    end else begin
      int unsigned b;
      kind = KEY_NEAR_BIT;
      b = $urandom_range(0, 59);
      r = r ^ (60'(1) << b);
    end
    return r;
  endfunction

  function em_key_t draw_key(bit is_src, output int unsigned kind);
    int unsigned r;
    em_key_t k;
    r = $urandom_range(0, 99);
    if (is_src && sfocus.size() > 0 && r < focus_pct) begin
      k = sfocus[$urandom_range(0, sfocus.size()-1)];
      kind = KEY_FOCUS;
      if ($urandom_range(0, 99) < focus_near_pct) k = near_key(k, kind);
      return k;
    end
    if ((!is_src || sfocus.size() == 0) && focus.size() > 0 && r < focus_pct) begin
      k = focus[$urandom_range(0, focus.size()-1)];
      kind = KEY_FOCUS;
      if ($urandom_range(0, 99) < focus_near_pct) k = near_key(k, kind);
      return k;
    end
    r = $urandom_range(0, 99);
    if (pool.size() > 0 && r < pool_pct) begin
      kind = KEY_POOL;
      return pool[$urandom_range(0, pool.size()-1)];
    end
    if (pool.size() > 0 && r < pool_pct + near_pct) begin
      return near_key(pool[$urandom_range(0, pool.size()-1)], kind);
    end
    kind = KEY_RANDOM;
    return rand_key();
  endfunction

  function void pool_add(em_key_t k);
    if (pool.size() < pool_max) pool.push_back(k);
    else pool[$urandom_range(0, pool_max-1)] = k;
  endfunction

  function void model_write(longint c, int unsigned tbl, int unsigned idx, em_entry_t e,
                            int unsigned src);
    model.write(c, tbl, idx, e, src);
    if (e.valid) pool_add(e.key);
  endfunction

  function bit ta_idle();
    return (ta_cur == null) && (ta_q.size() == 0);
  endfunction

  function bit mnt_idle();
    return mnt_q.size() == 0;
  endfunction

  function void ta_push(ita_em_ta_op op);
    ta_q.push_back(op);
  endfunction

  function void mnt_push(em_tbl_e tbl, int unsigned idx, em_entry_t e);
    mnt_op_t m;
    m.tbl = tbl;
    m.idx = idx;
    m.e = e;
    m.not_before = 0;
    mnt_q.push_back(m);
  endfunction

  // A maintenance write offered from cycle c on (taken in c unless a table-access write
  // executes then).
  function void mnt_push_at(em_tbl_e tbl, int unsigned idx, em_entry_t e, longint c);
    mnt_op_t m;
    m.tbl = tbl;
    m.idx = idx;
    m.e = e;
    m.not_before = c;
    mnt_q.push_back(m);
  endfunction

  // A lookup presented in cycle c (in place of the random one), with these keys.
  function ita_em_lkp present_at(longint c, em_key_t dk, em_key_t sk, bit learn);
    ita_em_lkp l;
    l = new();
    l.cyc = c;
    l.vld = 1'b1;
    l.dkey = dk;
    l.skey = sk;
    l.learn = learn;
    l.dkind = KEY_FOCUS;
    l.skind = KEY_FOCUS;
    dir_lk[c] = l;
    return l;
  endfunction

  // A bucket read of EM waiting for its slot.
  function bit bucket_read_waiting(ita_em_ta_op op);
    return (op != null) && !op.wr && op.owned && op.tbl != 2 && !op.exp_err && !op.replaced;
  endfunction

  // ---------------------------------------------------------------------------------------
  // The cycle
  // ---------------------------------------------------------------------------------------
  task tick();
    @(negedge vif.clk);
    n++;
    step();
  endtask

  task ticks(int unsigned k);
    repeat (k) tick();
  endtask

  function void step();
    bit rst_now;
    rst_now   = rst_req;
    init_now  = vif.init_done;
    vif.rst_n = !rst_now;
    if (rst_now && !rst_prev) on_reset_start();
    if (!rst_now && rst_prev) rst_release = n;
    check_init();
    if (!rst_now && have_reset) begin
      exec_ta_write();
      drive_mnt();
      hit_sets();
      drive_mhit();
    end else begin
      drive_mnt_idle();
      drive_mhit_idle();
      ta_wr_exec = 1'b0;
    end
    check_results();
    check_mrd_rsp();
    process_lookup(n - 6);
    if (!rst_now && have_reset) begin
      check_ta_rsp();
      track_serve();
      check_stall();
      drive_mrd();
      issue_ta();
      drive_lookup();
      check_mnt_ready();
    end else begin
      if (rst_now && n > rst_start && vif.ta_rsp.vld) error("table-access response in reset");
      drive_ta_idle();
      drive_lookup_idle();
      drive_mrd_idle();
    end
    rst_prev = rst_now;
    model.prune(n);
    while (lk.size() > 0 && lk[0].cyc < n - 12) void'(lk.pop_front());
  endfunction

  // ---------------------------------------------------------------------------------------
  // Reset and init sweep
  // ---------------------------------------------------------------------------------------
  function void on_reset_start();
    rst_start  = n;
    have_reset = 1'b1;
    n_resets++;
    init_seen = 1'b0;
    model.reset();
    foreach (lk[i]) begin
      // A reset in cycles t..t+3 clears the lookup of cycle t from the pipeline; results of
      // older lookups still come out but are not compared (the model restarted).
      if (lk[i].cyc >= n - 3) lk[i].cancelled = 1'b1;
    end
    if (ta_cur != null) ta_dropped.push_back(ta_cur);
    ta_cur = null;
    ta_q.delete();
    rdy_low_held.delete();
    mnt_q.delete();
    mnt_hold = 1'b0;
    mrd_q.delete();
    mrd_hold = 1'b0;
    mrd_wait_prev = 1'b0;
    mrd_fly.delete();
    mhit_q.delete();
    mhit_hold = 1'b0;
    idle_at.delete();
    dir_lk.delete();
    op_stalls = 0;
    op_last_stall = -1;
    lkp_enable = 1'b0;
  endfunction

  function void check_init();
    if (!have_reset || n <= rst_start) return;
    if (n == rst_start + 1 && init_now) error("o_init_done high in reset");
    if (rst_req || rst_prev) begin
      if (n > rst_start && init_now) error("o_init_done high during reset");
      return;
    end
    if (!init_seen && init_now) begin
      init_seen = 1'b1;
      init_cycles_last = int'(n - rst_release);
      if (init_cycles_last < init_n || init_cycles_last > init_n + 2) begin
        error($sformatf(
              "init sweep took %0d cycles, expected %0d (up to 2 more)", init_cycles_last, init_n));
      end
    end else if (init_seen && !init_now) begin
      error("o_init_done fell without a reset");
    end else if (!init_seen && n - rst_release > init_n + 2) begin
      if (n - rst_release == init_n + 3) error("o_init_done not raised after the init sweep");
    end
  endfunction

  task wait_init();
    int unsigned k;
    k = 0;
    while (!init_now && k < init_n + 200) begin
      tick();
      k++;
    end
    if (!init_now) error("init sweep never finished");
  endtask

  task do_reset(int unsigned hold);
    rst_req = 1'b1;
    ticks(hold);
    rst_req = 1'b0;
    tick();
  endtask

  // ---------------------------------------------------------------------------------------
  // Writes executed in this cycle, hit-bit sets
  // ---------------------------------------------------------------------------------------
  function void exec_ta_write();
    ta_wr_exec = 1'b0;
    if (ta_cur == null || !ta_cur.wr || ta_cur.req_cyc != n - 1 || ta_cur.in_init) return;
    if (!ta_cur.owned || ta_cur.exp_err) return;
    ta_wr_exec = 1'b1;
    model_write(n, ta_cur.tbl, ta_cur.index, em_entry_t'(ta_cur.wdata[73:0]), SRC_TA);
    n_writes++;
  endfunction

  function void drive_mnt_idle();
    vif.mnt_wr_vld   = 1'b0;
    vif.mnt_wr_tbl   = em_tbl_e'($urandom_range(0, 2));
    vif.mnt_wr_idx   = 16'($urandom);
    vif.mnt_wr_entry = em_entry_t'({$urandom, $urandom, $urandom});
  endfunction

  function void drive_mnt();
    bit rdy;
    rdy = vif.mnt_wr_rdy;
    if (!init_now || mnt_q.size() == 0 || n < mnt_q[0].not_before || !(mnt_hold || $urandom_range(
            0, 99
        ) < mnt_pct)) begin
      drive_mnt_idle();
      return;
    end
    mnt_hold = 1'b1;
    vif.mnt_wr_vld = 1'b1;
    vif.mnt_wr_tbl = mnt_q[0].tbl;
    vif.mnt_wr_idx = 16'(mnt_q[0].idx);
    vif.mnt_wr_entry = mnt_q[0].e;
    if (rdy) begin
      model_write(n, int'(mnt_q[0].tbl), mnt_q[0].idx, mnt_q[0].e, SRC_MNT);
      n_mnt_writes++;
      mnt_taken.push_back(n);
      void'(mnt_q.pop_front());
      mnt_hold = 1'b0;
    end
  endfunction

  function void check_mnt_ready();
    if (!init_now) begin
      if (vif.mnt_wr_rdy) error("maintenance write ready during the init sweep");
      if (vif.mnt_hit_rdy) error("maintenance hit-bit write ready during the init sweep");
      return;
    end
    if (ta_wr_exec && vif.mnt_wr_rdy) begin
      error("maintenance write ready in the cycle a table-access write executes");
    end
    if (!ta_wr_exec && !vif.mnt_wr_rdy) begin
      // A write held through the init sweep executes in a cycle known only from its
      // response (two cycles before it): checked there.
      if (ta_cur != null && ta_cur.wr && ta_cur.in_init) rdy_low_held.push_back(n);
      else error("maintenance write not ready without a table-access write executing");
    end
  endfunction

  // Source lookup of cycle n - 3: stage S sets the hit bit of the entry found.
  function void hit_sets();
    ita_em_lkp l;
    bit set;
    set = 1'b0;
    l   = get_lk(n - 3);
    if (l != null && l.vld && !l.cancelled) begin
      l.exp_src = model.lookup_at(l.skey, n - 1);
      if (l.learn && l.exp_src.hit) begin
        model.set_hit(n, int'(l.exp_src.where), int'(l.exp_src.loc), 1'b1, SRC_HIT);
        n_hitsets++;
        set = 1'b1;
      end
    end
    if (init_now && vif.mnt_hit_rdy == set) begin
      error($sformatf(
            "maintenance hit-bit ready %0b in a cycle where a lookup %s a hit bit",
            vif.mnt_hit_rdy,
            set ? "sets" : "does not set"
            ));
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Lookups
  // ---------------------------------------------------------------------------------------
  function void drive_lookup_idle();
    ita_em_lkp l;
    l = new();
    l.cyc = n;
    l.vld = 1'b0;
    lk.push_back(l);
    vif.lkp_vld   = 1'b0;
    vif.lkp_dkey  = rand_key();
    vif.lkp_skey  = rand_key();
    vif.lkp_learn = 1'($urandom);
    if (idle_at.exists(n)) idle_at.delete(n);
    run_cur = 0;
  endfunction

  function void count_run();
    run_cur++;
    if (run_cur > run_max) run_max = run_cur;
  endfunction

  function void drive_lookup();
    ita_em_lkp l;
    bit gap;
    gap = idle_at.exists(n);
    if (gap) begin
      idle_at.delete(n);
      n_gaps++;
    end
    if (dir_lk.exists(n)) begin
      // A directed lookup takes its cycle even where a stall asked for an idle slot (the
      // tests that place them have no read waiting then).
      l = dir_lk[n];
      dir_lk.delete(n);
      if (!init_now) begin
        error("testbench: directed lookup placed before the init sweep finished");
        drive_lookup_idle();
        return;
      end
      lk.push_back(l);
      vif.lkp_vld   = 1'b1;
      vif.lkp_dkey  = l.dkey;
      vif.lkp_skey  = l.skey;
      vif.lkp_learn = l.learn;
      n_lkp++;
      n_directed++;
      count_run();
      return;
    end
    if (!lkp_enable || !init_now || gap || $urandom_range(0, 99) >= lkp_pct) begin
      drive_lookup_idle();
      return;
    end
    l = new();
    l.cyc = n;
    l.vld = 1'b1;
    l.dkey = draw_key(1'b0, l.dkind);
    l.skey = draw_key(1'b1, l.skind);
    l.learn = ($urandom_range(0, 99) < learn_pct);
    lk.push_back(l);
    vif.lkp_vld   = 1'b1;
    vif.lkp_dkey  = l.dkey;
    vif.lkp_skey  = l.skey;
    vif.lkp_learn = l.learn;
    n_lkp++;
    count_run();
  endfunction

  function void check_results();
    ita_em_lkp l;
    bit exp_vld;
    if (!have_reset || n <= rst_start) return;
    l = get_lk(n - 4);
    exp_vld = (l != null) && l.vld && !l.cancelled;
    if (vif.res_vld !== exp_vld) begin
      error($sformatf(
            "o_res_vld = %0b, expected %0b (lookup of cycle %0d)", vif.res_vld, exp_vld, n - 4));
    end
    if (exp_vld && vif.res_vld) begin
      l.got = 1'b1;
      l.got_dst = vif.res_dst;
      l.got_src = vif.res_src;
    end
  endfunction

  function string res_str(em_result_t r);
    return $sformatf(
        "hit %0b where %0d loc %0d dest %0d/%0d static %0b",
        r.hit,
        r.where,
        r.loc,
        r.dest.kind,
        r.dest.index,
        r.is_static
    );
  endfunction

  function string key_str(em_key_t k);
    return $sformatf("{vid %03x, mac %012x}", k.vid, k.mac);
  endfunction

  // Compare the lookup of cycle t (its results came in t + 4) and collect the coverage of
  // the writes around it, once the table is known up to t + 5.
  function void process_lookup(longint t);
    ita_em_lkp  l;
    em_result_t ed;
    em_result_t es;
    l = get_lk(t);
    if (l == null || !l.vld || l.cancelled) return;
    if (!l.got) return;  // its o_res_vld error is reported already
    if (rst_start >= t) begin
      n_nocheck++;
      return;
    end
    ed = model.lookup_at(l.dkey, t + 2);
    es = model.lookup_at(l.skey, t + 2);
    n_checked++;
    if (l.got_dst !== ed) begin
      error($sformatf(
            "destination lookup of cycle %0d, key %s: got %s, expected %s",
            t,
            key_str(
                l.dkey
            ),
            res_str(
                l.got_dst
            ),
            res_str(
                ed
            )
            ));
    end
    if (l.got_src !== es) begin
      error($sformatf(
            "source lookup of cycle %0d, key %s: got %s, expected %s",
            t,
            key_str(
                l.skey
            ),
            res_str(
                l.got_src
            ),
            res_str(
                es
            )
            ));
    end
    n_kind[l.dkind][ed.hit]++;
    n_kind[l.skind][es.hit]++;
    if (ed.hit) n_hit_where[0][ed.where]++;
    if (es.hit) n_hit_where[1][es.where]++;
    if (model.any_write_after(t - 2)) begin
      cover_key(l.dkey, t);
      cover_key(l.skey, t);
    end
  endfunction

  // Which writes executed in t-1 .. t+5 changed the result of this key, and at which offset.
  function void cover_key(em_key_t k, longint t);
    em_result_t prev;
    em_result_t cur;
    int unsigned src;
    int unsigned tbl;
    bit [6:0] mask;
    mask = '0;
    prev = model.lookup_at(k, t - 2);
    for (int e = -1; e <= 5; e++) begin
      cur = model.lookup_at(k, t + e);
      if (cur !== prev) begin
        if (model.find_write(t + e, k, src, tbl) && src < 2) begin
          cov[src][tbl][e+1]++;
          mask[e+1] = 1'b1;
        end
      end
      prev = cur;
    end
    if (mask[2] && mask[3]) n_fwd_pair++;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Table access
  // ---------------------------------------------------------------------------------------
  function void drive_ta_idle();
    ta_req_t q;
    q = ta_req_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    q.vld = 1'b0;
    vif.ta_req = q;
  endfunction

  function void issue(ita_em_ta_op op);
    ta_req_t q;
    op.tag = ta_tag;
    ta_tag = ta_tag + 4'd1;
    op.req_cyc = n;
    op.chain_req = (ta_cur != null && ta_cur.replaced && ta_cur.next_op == op) ?
                   ta_cur.chain_req : n;
    op.in_init = !init_now;
    op.stall_delay = stall_delay;
    op.deaf = deaf;
    op.serve_cyc = -1;
    case (op.table_id)
      TBL_EM_BUCKET0: begin
        op.owned = 1'b1;
        op.tbl   = 0;
      end
      TBL_EM_BUCKET1: begin
        op.owned = 1'b1;
        op.tbl   = 1;
      end
      TBL_EM_CAM: begin
        op.owned = 1'b1;
        op.tbl   = 2;
      end
      default: op.owned = 1'b0;
    endcase
    if (op.owned) begin
      op.exp_err = (op.index >= model.depth(op.tbl));
      if (op.wr && op.wdata[73] && !model.dest_ok(em_dest_t'(op.wdata[11:0]))) begin
        op.exp_err = 1'b1;
      end
    end
    q.vld = 1'b1;
    q.tag = op.tag;
    q.wr = op.wr;
    // Read-and-clear is for counters; an EM table read with it set must not clear the entry
    // (the model keeps it, so a later read or lookup shows any clearing).
    q.clr = op.wr ? 1'b0 : 1'($urandom);
    q.table_id = op.table_id;
    q.index = TA_INDEX_W'(op.index);
    q.wdata = op.wdata;
    vif.ta_req = q;
    op_stalls = 0;
    op_last_stall = -1;
    op_nostall_reported = 1'b0;
    ta_cur = op;
  endfunction

  function void issue_ta();
    if (ta_cur != null && ta_cur.replace_delay > 0 && !ta_cur.done &&
        n == ta_cur.req_cyc + ta_cur.replace_delay) begin
      ita_em_ta_op old;
      old = ta_cur;
      old.replaced = 1'b1;
      ta_replaced.push_back(old);
      n_replaced++;
      issue(old.next_op);
      return;
    end
    if (ta_cur != null && !ta_cur.owned && n >= ta_cur.req_cyc + 30) begin
      ta_cur.done = 1'b1;  // a table of another unit: EM stayed silent
      ta_cur = null;
      ta_last_rsp = n;
    end
    if (ta_cur == null && ta_q.size() > 0 && n > ta_last_rsp && n >= ta_q[0].not_before &&
        !(mrd_hold && !ta_q[0].wr)) begin
      issue(ta_q.pop_front());
      return;
    end
    drive_ta_idle();
  endfunction

  function void track_serve();
    ita_em_lkp prev;
    if (!bucket_read_waiting(ta_cur) || ta_cur.serve_cyc >= 0 || n < ta_cur.req_cyc + 1) return;
    if (!init_now) return;
    prev = get_lk(n - 1);
    if (prev == null || !prev.vld) ta_cur.serve_cyc = n;
  endfunction

  function void check_ta_rsp();
    ta_rsp_t r;
    ita_em_ta_op op;
    int unsigned lat;
    r = vif.ta_rsp;
    if (!r.vld) begin
      if (r !== '0) error("o_ta_rsp not zero outside a response");
      return;
    end
    foreach (ta_replaced[i]) begin
      if (!ta_replaced[i].done && ta_replaced[i].tag == r.tag && ta_replaced[i].rsp_cyc < 0 &&
          (ta_cur == null || ta_cur.tag != r.tag)) begin
        error($sformatf("response with tag %0d of a request that was replaced", r.tag));
        ta_replaced[i].rsp_cyc = n;
        return;
      end
    end
    foreach (ta_dropped[i]) begin
      if (ta_dropped[i].rsp_cyc < 0 && ta_dropped[i].tag == r.tag &&
          (ta_cur == null || ta_cur.tag != r.tag)) begin
        ta_dropped[i].rsp_cyc = n;
        if (n > rst_start)
          error($sformatf("response with tag %0d of a request from before reset", r.tag));
        return;
      end
    end
    op = ta_cur;
    if (op == null || op.tag != r.tag || op.replaced) begin
      error($sformatf("unexpected table-access response, tag %0d", r.tag));
      return;
    end
    if (!op.owned) begin
      error($sformatf("EM answered a request for table 0x%02x", op.table_id));
      ta_cur = null;
      ta_last_rsp = n;
      return;
    end
    op.done = 1'b1;
    op.rsp_cyc = n;
    op.rsp_err = r.err;
    op.rdata = r.rdata;
    ta_cur = null;
    ta_last_rsp = n;
    lat = int'(n - op.req_cyc);
    if (r.err !== op.exp_err) begin
      error($sformatf(
            "%s of table 0x%02x index %0d: err %0b, expected %0b",
            op.wr ? "write" : "read",
            op.table_id,
            op.index,
            r.err,
            op.exp_err
            ));
    end
    if (op.exp_err) begin
      n_err_rsp++;
      if (lat > max_err_lat) max_err_lat = lat;
      if (op.wr && !op.in_init && lat != 3) begin
        error($sformatf("error response of a write %0d cycles after the request, expected 3", lat));
      end
      if (!op.in_init && lat > 21 + op.stall_delay) begin
        error($sformatf("error response %0d cycles after the request", lat));
      end
      return;
    end
    if (op.in_init) begin
      if (!init_now) error("table access answered during the init sweep");
      if (op.wr) model_write(n, op.tbl, op.index, em_entry_t'(op.wdata[73:0]), SRC_TA);
      foreach (rdy_low_held[i]) begin
        if (!op.wr || rdy_low_held[i] != n - 2) begin
          error($sformatf(
                "maintenance write not ready in cycle %0d (held %s answered in %0d)",
                rdy_low_held[i],
                op.wr ? "write" : "read",
                n
                ));
        end
      end
      rdy_low_held.delete();
    end else if (op.wr || op.tbl == 2) begin
      if (lat != 3) begin
        error($sformatf(
              "%s response %0d cycles after the request, expected 3",
              op.wr ? "write" : "CAM read",
              lat
              ));
      end
    end else begin
      if (op.serve_cyc < 0) begin
        error($sformatf("bucket read answered in cycle %0d before any free lookup slot", n));
      end else if (n != op.serve_cyc + 2) begin
        error($sformatf(
              "bucket read answered in cycle %0d, expected %0d (first free slot %0d)",
              n,
              op.serve_cyc + 2,
              op.serve_cyc
              ));
      end
      if (!op.deaf && lat > 21 + op.stall_delay) begin
        error($sformatf(
              "bucket read took %0d cycles under lookups, bound %0d", lat, 21 + op.stall_delay));
      end
      if (lat > 4) n_reads_full++;
      if (lat > max_rd_lat) max_rd_lat = lat;
    end
    if (op.wr) return;
    n_reads++;
    op.exp_rdata = model.rdata_at(op.tbl, op.index, n - 3);
    if (op.rdata !== op.exp_rdata) begin
      error($sformatf(
            "read of table %0d index %0d served in %0d: got %032x, expected %032x",
            op.tbl,
            op.index,
            n - 2,
            op.rdata,
            op.exp_rdata
            ));
    end
    if (op.exp_rdata[127]) n_reads_hit1++;
    else if (op.exp_rdata[73]) n_reads_hit0++;
    if (model.entry_at(op.tbl, op.index, n - 2) !== model.entry_at(op.tbl, op.index, n - 3)) begin
      n_read_same_wr++;
    end
  endfunction

  // o_ta_stall: only while a bucket read waits; a one-cycle pulse; first after 16 cycles of
  // waiting, then every further 16 cycles; honoured by an idle slot stall_delay cycles later.
  function void check_stall();
    bit waiting;
    waiting = bucket_read_waiting(ta_cur) && !ta_cur.in_init && n >= ta_cur.req_cyc + 1 &&
        (ta_cur.serve_cyc < 0 || ta_cur.serve_cyc == n);
    if (mrd_wait_prev && waiting)
      error("testbench: table-access and maintenance read wait at once");
    if (mrd_wait_prev) begin
      check_mrd_stall();
      return;
    end
    if (vif.ta_stall) begin
      n_stalls++;
      if (!waiting) error("o_ta_stall without a waiting bucket read or maintenance read");
      if (last_stall == n - 1) error("o_ta_stall high for more than one cycle");
      if (waiting) begin
        if (op_stalls == 0) begin
          // A request that replaced a held one inherits the older one's wait (the chapter
          // does not say; the engine keeps counting, which is what is accepted here).
          if (n < ta_cur.chain_req + 16 || n > ta_cur.chain_req + 18) begin
            error($sformatf(
                  "first o_ta_stall %0d cycles after the read request (16 to 18)",
                  n - ta_cur.chain_req
                  ));
          end
        end else begin
          n_stall_repeat++;
          if (n - op_last_stall < 16 || n - op_last_stall > 17) begin
            error($sformatf("o_ta_stall repeated after %0d cycles (16 to 17)", n - op_last_stall));
          end
        end
        op_stalls++;
        op_last_stall = n;
      end
      last_stall = n;
      if (!deaf) idle_at[n+stall_delay] = 1'b1;
    end else if (waiting && ta_cur.serve_cyc < 0 && op_stalls == 0 &&
                 n > ta_cur.req_cyc + 18 && !op_nostall_reported) begin
      op_nostall_reported = 1'b1;
      error("bucket read waited 18 cycles without o_ta_stall");
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Maintenance reads and hit-bit writes
  // ---------------------------------------------------------------------------------------
  // Ready of the maintenance read port (chapter "Interfaces": only in a free read slot not
  // taken by a table-access read): no lookup at stage R (none presented in the previous
  // cycle) and no table-access read served in this cycle.
  function bit ta_read_served_now();
    if (ta_cur == null || ta_cur.wr || !ta_cur.owned || ta_cur.exp_err || ta_cur.replaced) begin
      return 1'b0;
    end
    if (ta_cur.tbl == 2) return n == ta_cur.req_cyc + 1;
    return ta_cur.serve_cyc == n;
  endfunction

  function void drive_mrd_idle();
    vif.mnt_rd_vld = 1'b0;
    vif.mnt_rd_tbl = em_tbl_e'($urandom_range(0, 2));
    vif.mnt_rd_idx = 16'($urandom);
    mrd_wait_prev  = 1'b0;
  endfunction

  function void drive_mrd();
    ita_em_lkp prev;
    bit free;
    bit exp_rdy;
    bit rdy;
    prev = get_lk(n - 1);
    free = (prev == null) || !prev.vld;
    rdy = vif.mnt_rd_rdy;
    exp_rdy = init_now && free && !ta_read_served_now();
    // A table-access read held through the init sweep is served in a cycle this bench does
    // not predict: ready is not compared then.
    if (!(ta_cur != null && !ta_cur.wr && ta_cur.in_init) && rdy !== exp_rdy) begin
      error($sformatf(
            "o_mnt_rd_rdy = %0b, expected %0b (slot %s, table-access read %s)",
            rdy,
            exp_rdy,
            free ? "free" : "busy",
            ta_read_served_now() ? "served" : "none"
            ));
    end
    // A new read is offered only while no table-access read is outstanding (the two would
    // share one wait counter).
    if (!mrd_hold && (mrd_q.size() == 0 || !init_now ||
                      (ta_cur != null && !ta_cur.wr) || (ta_q.size() > 0 && !ta_q[0].wr))) begin
      drive_mrd_idle();
      return;
    end
    if (!mrd_hold) begin
      mrd_hold = 1'b1;
      mrd_start = n;
      mrd_stalls = 0;
      mrd_last_stall = -1;
      mrd_nostall_reported = 1'b0;
      mrd_deaf = 1'b0;
    end
    mrd_deaf |= deaf;
    vif.mnt_rd_vld = 1'b1;
    vif.mnt_rd_tbl = mrd_q[0].tbl;
    vif.mnt_rd_idx = 16'(mrd_q[0].idx);
    mrd_wait_prev  = !rdy;
    if (rdy) begin
      mnt_op_t m;
      int unsigned lat;
      m = mrd_q.pop_front();
      m.not_before = n;
      mrd_fly.push_back(m);
      mrd_hold = 1'b0;
      n_mrd++;
      lat = int'(n - mrd_start);
      if (lat > 0) n_mrd_waited++;
      if (lat > max_mrd_lat) max_mrd_lat = lat;
      if (!mrd_deaf && lat > 20 + stall_delay) begin
        error($sformatf(
              "maintenance read taken %0d cycles after it was offered, bound %0d",
              lat,
              20 + stall_delay
              ));
      end
    end
  endfunction

  // o_ta_stall for a waiting maintenance read: first 16 to 18 cycles after it was offered
  // (the same window as for a table-access read, counted from its first waiting cycle), then
  // every 16 to 17 cycles.
  function void check_mrd_stall();
    if (vif.ta_stall) begin
      n_stalls++;
      n_mrd_stalls++;
      if (last_stall == n - 1) error("o_ta_stall high for more than one cycle");
      if (mrd_stalls == 0) begin
        if (n < mrd_start + 15 || n > mrd_start + 17) begin
          error($sformatf(
                "first o_ta_stall %0d cycles after the maintenance read was offered %s",
                n - mrd_start,
                "(15 to 17)"
                ));
        end
      end else begin
        n_stall_repeat++;
        if (n - mrd_last_stall < 16 || n - mrd_last_stall > 17) begin
          error($sformatf("o_ta_stall repeated after %0d cycles (16 to 17)", n - mrd_last_stall));
        end
      end
      mrd_stalls++;
      mrd_last_stall = n;
      last_stall = n;
      if (!deaf) idle_at[n+stall_delay] = 1'b1;
    end else if (mrd_stalls == 0 && n > mrd_start + 17 && !mrd_nostall_reported) begin
      mrd_nostall_reported = 1'b1;
      error("maintenance read waited 17 cycles without o_ta_stall");
    end
  endfunction

  // Read data two cycles after the read was taken: the entry and hit bit after every write
  // executed before the cycle it was taken in.
  function void check_mrd_rsp();
    bit exp_vld;
    if (!have_reset || n <= rst_start) return;
    exp_vld = (mrd_fly.size() > 0) && (mrd_fly[0].not_before == n - 2);
    if (vif.mnt_rd_rsp_vld !== exp_vld) begin
      error($sformatf("o_mnt_rd_vld = %0b, expected %0b", vif.mnt_rd_rsp_vld, exp_vld));
    end
    if (exp_vld) begin
      mnt_op_t m;
      em_entry_t e;
      bit h;
      m = mrd_fly.pop_front();
      e = model.entry_at(int'(m.tbl), m.idx, n - 3);
      h = model.hit_at(int'(m.tbl), m.idx, n - 3);
      if (vif.mnt_rd_entry !== e || vif.mnt_rd_hit !== h) begin
        error($sformatf(
              "maintenance read of table %0d index %0d taken in %0d: got %s hit %0b, %s",
              m.tbl,
              m.idx,
              n - 2,
              $sformatf(
                  "%019x", vif.mnt_rd_entry
              ),
              vif.mnt_rd_hit,
              $sformatf(
                  "expected %019x hit %0b", e, h
              )
              ));
      end
      if (h) n_mrd_hit1++;
    end
    while (mrd_fly.size() > 0 && mrd_fly[0].not_before < n - 2) begin
      error("testbench: maintenance read response passed");
      void'(mrd_fly.pop_front());
    end
  endfunction

  function void drive_mhit_idle();
    vif.mnt_hit_vld = 1'b0;
    vif.mnt_hit_tbl = em_tbl_e'($urandom_range(0, 2));
    vif.mnt_hit_idx = 16'($urandom);
    vif.mnt_hit_val = 1'($urandom);
  endfunction

  // After hit_sets(): the lookup's hit-bit set of this cycle is logged first; the port's ready
  // is low in such a cycle (checked there), so the two never meet.
  function void drive_mhit();
    bit rdy;
    rdy = vif.mnt_hit_rdy;
    if (!init_now || mhit_q.size() == 0) begin
      drive_mhit_idle();
      return;
    end
    vif.mnt_hit_vld = 1'b1;
    vif.mnt_hit_tbl = mhit_q[0].tbl;
    vif.mnt_hit_idx = 16'(mhit_q[0].idx);
    vif.mnt_hit_val = mhit_q[0].e.valid;
    if (rdy) begin
      model.set_hit(n, int'(mhit_q[0].tbl), mhit_q[0].idx, mhit_q[0].e.valid, SRC_MNT);
      void'(mhit_q.pop_front());
      n_mhit++;
      if (mhit_hold) n_mhit_held++;
      mhit_hold = 1'b0;
    end else begin
      mhit_hold = 1'b1;
    end
  endfunction

  function void mrd_push(em_tbl_e tbl, int unsigned idx);
    mnt_op_t m;
    m.tbl = tbl;
    m.idx = idx;
    m.e = '0;
    m.not_before = 0;
    mrd_q.push_back(m);
  endfunction

  function void mhit_push(em_tbl_e tbl, int unsigned idx, bit val);
    mnt_op_t m;
    m.tbl = tbl;
    m.idx = idx;
    m.e = '0;
    m.e.valid = val;
    m.not_before = 0;
    mhit_q.push_back(m);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Helpers for tests
  // ---------------------------------------------------------------------------------------
  task wait_ta();
    int unsigned k;
    k = 0;
    while (!ta_idle() && k < 5000) begin
      tick();
      k++;
    end
    if (!ta_idle()) error("table access never completed");
  endtask

  task wait_mnt();
    int unsigned k;
    k = 0;
    while (!(mnt_idle() && mrd_q.size() == 0 && !mrd_hold && mrd_fly.size() == 0 &&
             mhit_q.size() == 0) && k < 5000) begin
      tick();
      k++;
    end
    if (!mnt_idle()) error("maintenance writes never taken");
    if (mrd_q.size() > 0 || mrd_fly.size() > 0) begin
      error($sformatf(
            "maintenance reads never completed (%0d queued, %0d in flight, held %0b)",
            mrd_q.size(),
            mrd_fly.size(),
            mrd_hold
            ));
    end
    if (mhit_q.size() > 0) error("maintenance hit-bit writes never taken");
  endtask

  // Let every lookup in flight come out and be compared.
  task drain();
    bit en;
    en = lkp_enable;
    wait_ta();
    wait_mnt();
    lkp_enable = 1'b0;
    ticks(10);
    lkp_enable = en;
  endtask

  function void report();
    $display("em env: %0d lookups presented, %0d compared, %0d not compared (reset), %s", n_lkp,
             n_checked, n_nocheck, $sformatf("longest run of back-to-back lookups %0d", run_max));
    $display("em env: hits dst where 0/1/2 = %0d/%0d/%0d, src = %0d/%0d/%0d", n_hit_where[0][0],
             n_hit_where[0][1], n_hit_where[0][2], n_hit_where[1][0], n_hit_where[1][1],
             n_hit_where[1][2]);
    $display("em env: keys (miss/hit): pool %0d/%0d near-vid %0d/%0d near-bit %0d/%0d %s",
             n_kind[KEY_POOL][0], n_kind[KEY_POOL][1], n_kind[KEY_NEAR_VID][0],
             n_kind[KEY_NEAR_VID][1], n_kind[KEY_NEAR_BIT][0], n_kind[KEY_NEAR_BIT][1],
             $sformatf("random %0d/%0d focus %0d/%0d", n_kind[KEY_RANDOM][0],
                       n_kind[KEY_RANDOM][1], n_kind[KEY_FOCUS][0], n_kind[KEY_FOCUS][1]));
    $display("em env: %0d TA writes, %0d maintenance writes, %0d reads (%0d behind lookups,%s",
             n_writes, n_mnt_writes, n_reads, n_reads_full,
             $sformatf(
                 " max %0d cycles), hit bit 1/0 %0d/%0d, %0d error responses (max %0d cycles)",
                 max_rd_lat, n_reads_hit1, n_reads_hit0, n_err_rsp, max_err_lat));
    $display("em env: %0d stalls (%0d repeated), %0d idle slots left for them, %0d replaced %s",
             n_stalls, n_stall_repeat, n_gaps, n_replaced,
             $sformatf("requests, %0d hit-bit sets, %0d reads in the cycle of a write to the entry",
                       n_hitsets, n_read_same_wr));
    for (int s = 0; s < 2; s++) begin
      for (int t = 0; t < 3; t++) begin
        $display(
            "em env: coverage %s writes to %s, exec offset -1..+5: %0d %0d %0d %0d %0d %0d %0d",
            s == 0 ? "TA " : "MNT", t == 2 ? "CAM" : (t == 0 ? "T0 " : "T1 "), cov[s][t][0],
            cov[s][t][1], cov[s][t][2], cov[s][t][3], cov[s][t][4], cov[s][t][5], cov[s][t][6]);
      end
    end
    $display("em env: %0d lookups changed by writes in both t+1 and t+2, %0d resets", n_fwd_pair,
             n_resets);
    $display("em env: %0d maintenance reads (%0d waited, max %0d cycles, %0d stalls, %0d %s",
             n_mrd, n_mrd_waited, max_mrd_lat, n_mrd_stalls, n_mrd_hit1,
             $sformatf("with hit bit 1), %0d hit-bit writes (%0d waited for ready)", n_mhit,
                       n_mhit_held));
  endfunction
endclass : ita_em_env
