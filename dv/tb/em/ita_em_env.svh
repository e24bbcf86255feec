// ita_em_env: cycle engine of the EM testbench. It drives ita_em (lookups with their ingress
// port, table access as CTL, reset), samples every output once per cycle and checks it
// against ita_em_model and the rules of the specification chapter "Exact-match engine",
// including its learning, learn-notify and aging sections.
//
// Timing: tick() waits for the falling clock edge of cycle n, reads the outputs of cycle n
// (registered, or combinational from state only) and drives the inputs of cycle n, which the
// engine samples at the next rising edge. With that numbering (chapter "Pipeline and
// latency", "Read-after-write forwarding", "Table access", "Maintenance slots"):
//   lookup presented in n            -> o_res_vld and results in n + 4;
//   table-access write requested in r -> executed in c >= r + 1 (r + 1 while no maintenance
//                                       slot can be in flight), answered in c + 2;
//   CAM, TBL_EM_CFG, TBL_EM_LEARNQ read requested in r -> served in r + 1, answered r + 3;
//   bucket read requested in r       -> served in the first c >= r + 1 whose stage R holds no
//                                       lookup (no lookup presented in c - 1) nor slot;
//   source hit of the lookup in t    -> hit bit set in t + 3 (stage S);
//   learn event of the lookup in t   -> admitted to the learn queue (or dropped) in t + 4;
//   maintenance slot presented in t  -> hit-bit write in t + 3, entry write in t + 4, event
//                                       and interrupt pulse in t + 5;
//   lookup in t sees the writes executed up to t + 2; a read served in c those up to c - 1.
// The engine picks the cycle of each maintenance slot itself (an idle lookup slot), so the
// bench learns it from the slot's event (t = event cycle - 5) and then decides from its own
// model what the slot must have done (which queue entry, which way, which event). An aging
// visit that only clears a hit bit makes no event: while aging has been on since the last
// reset, hit bits read through table access are not compared and an age-out is attributed
// to the next dynamic entry in sweep order that no source lookup has hit for a sweep time.
// Everything that depends on a cycle the bench learns later (learn-queue admissions, the
// queue's fill, learn-queue reads) is decided five cycles late, in cycle order.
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
  bit trace = 1'b0;  // +em_trace: one line per maintenance slot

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

  // Learning and aging: the configuration table as executed, the learn queue as the chapter
  // defines it, what the engine put out (events, interrupts) by cycle.
  typedef struct {
    longint      cyc;
    int unsigned mode;
    bit          age_en;
    bit          age_ntf;
    int unsigned gap;
    int unsigned period;
    int unsigned ntf;
  } cfg_rec_t;
  typedef struct {
    em_key_t key;
    port_t   port;
    bit      move;
    longint  push;
  } lq_ent_t;
  cfg_rec_t cfg_hist[$];
  int unsigned lq_depth;
  lq_ent_t lq[$];
  longint gap_next = 0;  // first cycle a learn event may be admitted (rate limit)
  cnt_evt_t evt_at[longint];
  bit irq_fail_at[longint];
  bit irq_ntf_at[longint];
  bit irq_age_at[longint];
  ita_em_ta_op lq_rd_at[longint];  // learn-queue reads by the cycle they are served in
  ita_em_ta_op cfg_rd_at[longint];  // TBL_EM_CFG reads likewise (LQ_FILL)
  longint pop_cyc = -10;  // last cycle the model queue was popped
  longint last_slot = -10;  // last maintenance slot known from an event
  longint slots[$];  // maintenance slots known from their events (recent)
  bit maint_ever = 1'b0;  // learning in hardware mode or aging on since reset
  longint last_maint = -100;  // last cycle a maintenance slot could have been issued in
  bit aging_ever = 1'b0;
  int unsigned age_pos = 0;  // next entry of the sweep order after the last age-out
  int unsigned lq_ev_pending = 0;  // learn events of lookups not yet admitted or dropped
  longint lq_last_push = -100;
  port_t port_of[em_key_t];  // a test's fixed ingress port of a source key
  int unsigned n_evt[8];  // events by em_evt_e
  int unsigned n_learn_ev = 0;  // learn events made by lookups (model)
  int unsigned n_admit = 0;
  int unsigned n_drop_gap = 0;
  int unsigned n_drop_full = 0;
  int unsigned n_ntf_irq = 0;
  int unsigned n_fail_irq = 0;
  int unsigned n_age_irq = 0;
  int unsigned n_lq_reads = 0;
  int unsigned n_lq_reads_valid = 0;
  int unsigned n_ta_wr_late = 0;  // table-access writes held for a maintenance slot
  longint learn_slot_cyc[$];  // cycles of learn slots (rate figures)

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
  int unsigned n_mnt_writes = 0;  // writes of the learn engine and the sweeper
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
    trace = $test$plusargs("em_trace");
    this.nb = nb;
    this.ncam = ncam;
    this.nports = nports;
    this.ngroups = ngroups;
    init_n = (4 * nb > ncam) ? 4 * nb : ncam;
    lq_depth = (8 * nb >= 1024) ? 32 : 8;
    model = new(nb, ncam, nports, ngroups);
    foreach (n_evt[i]) n_evt[i] = 0;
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
    if (src == SRC_MNT) n_mnt_writes++;
  endfunction

  function bit ta_idle();
    return (ta_cur == null) && (ta_q.size() == 0);
  endfunction

  function void ta_push(ita_em_ta_op op);
    ta_q.push_back(op);
  endfunction

  // A lookup presented in cycle c (in place of the random one), with these keys.
  function ita_em_lkp present_at(longint c, em_key_t dk, em_key_t sk, bit learn, int port = -1);
    ita_em_lkp l;
    l = new();
    l.port = (port < 0) ? draw_port(sk) : port_t'(port);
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
    check_results();
    sample_events();
    if (!rst_now && have_reset) begin
      // Order matters (changes of one location are logged in execution order): hit-bit sets
      // of the lookup of n - 6 (cycle n - 3), the slot of n - 5 (n - 2, n - 1), the
      // table-access write answered now (n - 2, after a slot's writes of n - 3 and earlier).
      hit_sets();
      slot_events(n - 5);
      admissions(n - 5);
      check_ta_rsp();
    end
    process_lookup(n - 6);
    cover_lookup(n - 8);
    if (!rst_now && have_reset) begin
      track_serve();
      check_stall();
      issue_ta();
      drive_lookup();
    end else begin
      if (rst_now && n > rst_start && vif.ta_rsp.vld) error("table-access response in reset");
      drive_ta_idle();
      drive_lookup_idle();
    end
    rst_prev = rst_now;
    model.prune(n);
    if (model.n_order_err > 0) begin
      error("testbench: model changes of one location logged out of order");
      model.n_order_err = 0;
    end
    while (lk.size() > 0 && lk[0].cyc < n - 14) void'(lk.pop_front());
    while (slots.size() > 0 && slots[0] < n - 40) void'(slots.pop_front());
    if (evt_at.exists(n - 40)) evt_at.delete(n - 40);
    if (irq_fail_at.exists(n - 40)) irq_fail_at.delete(n - 40);
    if (irq_ntf_at.exists(n - 40)) irq_ntf_at.delete(n - 40);
    if (irq_age_at.exists(n - 40)) irq_age_at.delete(n - 40);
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
    idle_at.delete();
    cfg_reset(n);
    lq.delete();
    lq_ev_pending = 0;
    gap_next = 0;
    lq_rd_at.delete();
    cfg_rd_at.delete();
    slots.delete();
    last_slot = -10;
    pop_cyc = -10;
    maint_ever = 1'b0;
    last_maint = -100;
    aging_ever = 1'b0;
    age_pos = 0;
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
  // Hit-bit sets and learn events of lookups
  // ---------------------------------------------------------------------------------------
  // Source lookup of cycle n - 6: its result (the table after n - 4) is known now; stage S
  // (n - 3) set the hit bit of the entry found and made its learn event.
  function void hit_sets();
    ita_em_lkp l;
    longint t;
    t = n - 6;
    l = get_lk(t);
    if (l == null || !l.vld || l.cancelled || l.cyc <= rst_start) return;
    l.exp_src = model.lookup_at(l.skey, t + 2);
    if (l.learn && l.exp_src.hit) begin
      model.set_hit(t + 3, int'(l.exp_src.where), int'(l.exp_src.loc), 1'b1, SRC_HIT);
      n_hitsets++;
    end
    l.lev = 1'b0;
    if (l.learn && cfg_at(t + 3).mode inside {1, 2} && !l.skey.mac[40]) begin
      if (!l.exp_src.hit) l.lev = 1'b1;
      else if (!l.exp_src.is_static &&
               !(l.exp_src.dest.kind == EMD_PORT && l.exp_src.dest.index == GROUP_W'(l.port)))
        l.lev = 1'b1;
    end
    l.lev_move = l.exp_src.hit;
    if (l.lev) begin
      n_learn_ev++;
      lq_ev_pending++;
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Configuration table, events, learn queue, maintenance slots
  // ---------------------------------------------------------------------------------------
  function void cfg_reset(longint c);
    cfg_rec_t r;
    r = '{c, 0, 1'b0, 1'b0, 0, 0, 0};
    cfg_hist.delete();
    cfg_hist.push_back(r);
  endfunction

  function cfg_rec_t cfg_at(longint c);
    for (int i = cfg_hist.size() - 1; i >= 0; i--) if (cfg_hist[i].cyc <= c) return cfg_hist[i];
    return cfg_hist[0];
  endfunction

  function cfg_rec_t cfg_now();
    return cfg_hist[$];
  endfunction

  // A TBL_EM_CFG write executed in cycle c.
  function void cfg_write(longint c, logic [127:0] d);
    cfg_rec_t r;
    r.cyc = c;
    r.mode = d[1:0];
    r.age_en = d[2];
    r.age_ntf = d[3];
    r.gap = d[31:16];
    r.period = d[63:32];
    r.ntf = d[71:64];
    cfg_hist.push_back(r);
    while (cfg_hist.size() > 64) void'(cfg_hist.pop_front());
    if (r.mode == 1 || r.age_en) maint_ever = 1'b1;
    if (r.age_en) aging_ever = 1'b1;
  endfunction

  function void sample_events();
    cnt_evt_t e;
    e = vif.evt_em;
    if (!have_reset || n <= rst_start) return;
    if ((rst_req || rst_prev || !init_now) &&
        (e.vld || vif.irq_learn_fail || vif.irq_learn_ntf || vif.irq_age_out)) begin
      error("maintenance event or interrupt during reset or the init sweep");
    end
    if (e.vld) begin
      evt_at[n] = e;
      if (e.idx > EMEV_AGE_OUT) error($sformatf("o_evt_em idx %0d is no em_evt_e", e.idx));
      if (e.bytes !== '0) error("o_evt_em bytes not zero");
      n_evt[e.idx[2:0]]++;
    end else if (e !== '0 && e.vld !== 1'b0) begin
      error("o_evt_em.vld unknown");
    end
    irq_fail_at[n] = vif.irq_learn_fail;
    irq_ntf_at[n]  = vif.irq_learn_ntf;
    irq_age_at[n]  = vif.irq_age_out;
  endfunction

  function bit evt_is(longint c, em_evt_e k);
    return evt_at.exists(c) && evt_at[c].idx == CNT_IDX_W'(k);
  endfunction

  function bit slot_known(longint c);
    foreach (slots[i]) if (slots[i] == c) return 1'b1;
    return 1'b0;
  endfunction

  function lq_ent_t lq_pop(longint c);
    lq_ent_t h;
    h = lq.pop_front();
    if (pop_cyc == c) error($sformatf("learn queue popped twice in cycle %0d", c));
    pop_cyc = c;
    return h;
  endfunction

  // What the cycle-t slot did, from its event in t + 5 (now): a learn re-check, an aging visit,
  // or (a lookup) nothing here; a learn-queue read served in t pops the queue likewise.
  function void slot_events(longint t);
    ita_em_lkp l;
    bit is_lkp;
    bit have;
    cnt_evt_t e;
    bit exp_fail;
    bit exp_age;
    longint c;
    c = t + 5;
    if (t <= rst_start || !init_now) return;
    l = get_lk(t);
    is_lkp = (l != null) && l.vld;
    have = evt_at.exists(c);
    if (have) e = evt_at[c];
    exp_fail = 1'b0;
    exp_age  = 1'b0;
    if (lq_rd_at.exists(t)) begin
      ita_em_ta_op op;
      logic [127:0] d;
      op = lq_rd_at[t];
      lq_rd_at.delete(t);
      d = '0;
      d[79:72] = 8'(lq.size());
      if (lq.size() > 0) begin
        lq_ent_t h;
        h = lq_pop(t);
        d[47:0] = h.key.mac;
        d[59:48] = h.key.vid;
        d[63:60] = 4'(h.port);
        d[64] = h.move;
        d[65] = 1'b1;
        n_lq_reads_valid++;
      end
      n_lq_reads++;
      if (!op.done) error($sformatf("learn-queue read served in %0d not answered", t));
      else if (op.rdata !== d) begin
        error($sformatf("learn-queue read served in %0d: got %032x, expected %032x", t, op.rdata, d
              ));
      end
    end
    if (have && e.idx != CNT_IDX_W'(EMEV_LEARN_QFULL)) begin
      if (is_lkp) begin
        error(
            $sformatf(
            "maintenance event %0d in cycle %0d for cycle %0d, which carried a lookup", e.idx, c, t
            ));
      end else if (last_slot == t - 1) begin
        error($sformatf("maintenance slots in consecutive cycles %0d and %0d", t - 1, t));
      end
      if (ta_cur != null && ta_cur.owned && ta_cur.req_cyc < t && !ta_cur.done) begin
        error($sformatf("maintenance slot in cycle %0d while a table access of EM was held", t));
      end
      last_slot = t;
      slots.push_back(t);
      if (e.idx == CNT_IDX_W'(EMEV_AGE_OUT)) begin
        exp_age = cfg_at(t).age_ntf;
        age_visit(t);
      end else begin
        exp_fail = learn_slot(t, em_evt_e'(e.idx[2:0]));
      end
    end else if (have && !is_lkp) begin
      error($sformatf("EMEV_LEARN_QFULL in cycle %0d for cycle %0d, which carried no lookup", c, t
            ));
    end
    if (irq_fail_at.exists(c) && irq_fail_at[c] !== exp_fail) begin
      error($sformatf(
            "o_irq_learn_fail = %0b in cycle %0d, expected %0b", irq_fail_at[c], c, exp_fail));
    end
    if (irq_fail_at.exists(c) && irq_fail_at[c]) n_fail_irq++;
    if (irq_age_at.exists(c) && irq_age_at[c] !== exp_age) begin
      error($sformatf("o_irq_age_out = %0b in cycle %0d, expected %0b", irq_age_at[c], c, exp_age));
    end
    if (irq_age_at.exists(c) && irq_age_at[c]) n_age_irq++;
  endfunction

  // A learn re-check presented in t (chapter "Learning", learn engine); returns whether it
  // must pulse IRQ_EM_LEARN_FAIL.
  function bit learn_slot(longint t, em_evt_e got);
    lq_ent_t h;
    em_result_t r;
    em_evt_e ex;
    em_entry_t ne;
    int unsigned tbl;
    int unsigned idx;
    bit wr;
    learn_slot_cyc.push_back(t);
    if (cfg_at(t).mode != 1)
      error($sformatf("learn slot in cycle %0d, learn mode %0d", t, cfg_at(t).mode));
    if (lq.size() == 0) begin
      error($sformatf("learn event %0d of a slot in cycle %0d with the learn queue empty", got, t));
      return got == EMEV_LEARN_FAIL;
    end
    h  = lq_pop(t);
    r  = model.lookup_at(h.key, t + 2);
    wr = 1'b0;
    ne = '0;
    if (r.hit) begin
      if (r.is_static || (r.dest.kind == EMD_PORT && r.dest.index == GROUP_W'(h.port))) begin
        ex = EMEV_LEARN_DUP;
      end else begin
        ex = EMEV_LEARN_MOVE;
        tbl = r.where;
        idx = r.loc;
        ne = model.entry_at(tbl, idx, t + 2);
        ne.dest.kind = EMD_PORT;
        ne.dest.index = GROUP_W'(h.port);
        wr = 1'b1;
      end
    end else if (model.learn_place(h.key, t + 2, tbl, idx)) begin
      ex = EMEV_LEARN_INSERT;
      ne.valid = 1'b1;
      ne.key = h.key;
      ne.dest.kind = EMD_PORT;
      ne.dest.index = GROUP_W'(h.port);
      wr = 1'b1;
    end else begin
      ex = EMEV_LEARN_FAIL;
    end
    if (trace) begin
      $display("trace: cycle %0d: learn slot of %0d, key %s port %0d: %s (expected %s%s)", n, t,
               key_str(h.key), h.port, got.name(), ex.name(), wr ? $sformatf
               (", table %0d index %0d", tbl, idx) : "");
    end
    if (got != ex) begin
      error($sformatf(
            "learn slot of cycle %0d, key %s port %0d: event %s, expected %s",
            t,
            key_str(
                h.key
            ),
            h.port,
            got.name(),
            ex.name()
            ));
    end
    if (wr) begin
      model.set_hit(t + 3, tbl, idx, 1'b1, SRC_MNT);
      model_write(t + 4, tbl, idx, ne, SRC_MNT);
    end
    return ex == EMEV_LEARN_FAIL;
  endfunction

  // An age-out presented in t: the first dynamic entry in sweep order from the last age-out on
  // that is valid at t + 2 and that no source hit has marked for a sweep time.
  function void age_visit(longint t);
    int unsigned ntot;
    int unsigned f;
    int unsigned tbl;
    int unsigned idx;
    longint sweep;
    cfg_rec_t cf;
    cf = cfg_at(t);
    if (!cf.age_en) error($sformatf("age-out of a slot in cycle %0d with aging off", t));
    ntot  = 8 * nb + ncam;
    sweep = longint'(ntot) * ((cf.period > 2) ? cf.period : 2);
    for (int unsigned i = 0; i < ntot; i++) begin
      em_entry_t e;
      f = (age_pos + i) % ntot;
      model.unflat(f, tbl, idx);
      e = model.entry_at(tbl, idx, t + 2);
      if (e.valid && !e.is_static && model.last_set[f] < t - sweep) begin
        age_pos = (f + 1) % ntot;
        model_write(t + 4, tbl, idx, '0, SRC_MNT);
        return;
      end
    end
    error($sformatf("age-out of a slot in cycle %0d with no dynamic entry idle for a sweep", t));
  endfunction

  // Learn event of the lookup of a - 4 enters the queue in a, or is dropped (rate limit, full
  // queue) with EMEV_LEARN_QFULL in a + 1; the notify pulse in a + 1.
  function void admissions(longint a);
    ita_em_lkp l;
    bit exp_qfull;
    bit exp_ntf;
    int unsigned fill;
    cfg_rec_t cf;
    if (a - 4 <= rst_start) return;
    l = get_lk(a - 4);
    exp_qfull = 1'b0;
    exp_ntf = 1'b0;
    cf = cfg_at(a);
    if (l != null && l.vld && !l.cancelled && l.lev) begin
      if (lq_ev_pending > 0) lq_ev_pending--;
      fill = lq.size() + ((pop_cyc == a) ? 1 : 0);
      if (a < gap_next) begin
        exp_qfull = 1'b1;
        n_drop_gap++;
      end else if (fill >= lq_depth) begin
        exp_qfull = 1'b1;
        n_drop_full++;
      end else begin
        lq_ent_t q;
        q.key  = l.skey;
        q.port = l.port;
        q.move = l.lev_move;
        q.push = a;
        lq.push_back(q);
        lq_last_push = a;
        n_admit++;
        // The gap counter is loaded with LEARN_GAP in the cycle of the admission and counts
        // down once per cycle from the next: zero (admission allowed) LEARN_GAP + 1 cycles on.
        gap_next = (cf.gap == 0) ? a : a + cf.gap + 1;
        if (cf.mode == 2 && cf.ntf != 0 && lq.size() == cf.ntf) exp_ntf = 1'b1;
      end
    end
    if (evt_is(a + 1, EMEV_LEARN_QFULL) != exp_qfull) begin
      error($sformatf(
            "EMEV_LEARN_QFULL %0s in cycle %0d (learn event of the lookup of %0d)",
            exp_qfull ? "missing" : "unexpected",
            a + 1,
            a - 4
            ));
    end
    if (irq_ntf_at.exists(a + 1) && irq_ntf_at[a+1] !== exp_ntf) begin
      error($sformatf(
            "o_irq_learn_ntf = %0b in cycle %0d, expected %0b (fill %0d, level %0d)",
            irq_ntf_at[a+1],
            a + 1,
            exp_ntf,
            lq.size(),
            cf.ntf
            ));
    end
    if (exp_ntf) n_ntf_irq++;
    if (cfg_rd_at.exists(a)) begin
      ita_em_ta_op op;
      int unsigned f1;
      op = cfg_rd_at[a];
      cfg_rd_at.delete(a);
      f1 = op.rdata[103:96];
      if (op.done && f1 != lq.size() && f1 != lq.size() + ((pop_cyc == a) ? 1 : 0) &&
          !(l != null && l.vld && f1 == lq.size() - 1)) begin
        error($sformatf(
              "TBL_EM_CFG read served in %0d: LQ_FILL %0d, queue holds %0d", a, f1, lq.size()));
      end
    end
  endfunction

  // A maintenance slot may wait or be in flight: learning in hardware mode with entries
  // queued (the model's queue is five cycles behind, so also for a while after), or aging on.
  function bit maint_possible();
    cfg_rec_t cf;
    cf = cfg_now();
    if (cf.age_en) return 1'b1;
    if (cf.mode != 1) return 1'b0;
    return lq.size() > 0 || n - last_slot < 40 || n - lq_last_push < 40 || lq_ev_pending > 0;
  endfunction

  // Paired writes (run learn): the idle slot of this cycle is where a waiting learn entry
  // goes (the queue holds moves of pair_key); a table-access write of pair_key's entry
  // requested three cycles later is held behind that slot's write and executes the cycle
  // after it, so the lookup three cycles after the slot sees the learn write from stage R's
  // cycle and the table-access write from stage C's cycle.
  bit pair_on = 1'b0;
  em_key_t pair_key;
  int unsigned n_pair_ops = 0;

  function void pair_write();
    em_result_t r;
    em_entry_t e;
    ita_em_ta_op op;
    logic [127:0] d;
    if (!ta_idle() || lq.size() == 0) return;
    r = model.lookup_at(pair_key, n + 100);
    if (!r.hit) return;
    e = model.entry_at(r.where, r.loc, n + 100);
    e.dest.kind = EMD_PORT;
    e.dest.index = GROUP_W'($urandom_range(0, nports));
    d = '0;
    d[75:0] = e;
    case (r.where)
      0: op = new(1'b1, TBL_EM_BUCKET0, r.loc, d);
      1: op = new(1'b1, TBL_EM_BUCKET1, r.loc, d);
      default: op = new(1'b1, TBL_EM_CAM, r.loc, d);
    endcase
    op.not_before = n + 3;
    ta_push(op);
    n_pair_ops++;
  endfunction

  function int unsigned draw_port(em_key_t sk);
    if (port_of.exists(sk)) return port_of[sk];
    return $urandom_range(0, nports);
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
    vif.lkp_port  = port_t'($urandom);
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
      if (pair_on) pair_write();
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
      vif.lkp_port  = l.port;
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
    l.port = draw_port(l.skey);
    lk.push_back(l);
    vif.lkp_vld   = 1'b1;
    vif.lkp_dkey  = l.dkey;
    vif.lkp_skey  = l.skey;
    vif.lkp_learn = l.learn;
    vif.lkp_port  = l.port;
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

  // Compare the lookup of cycle t (its results came in t + 4) with the table as it stood
  // after cycle t + 2.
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
  endfunction

  // Coverage of the writes around the lookup of cycle t, once every write executed up to
  // t + 5 is logged (a table-access write is logged at its answer, two cycles later).
  function void cover_lookup(longint t);
    ita_em_lkp l;
    l = get_lk(t);
    if (l == null || !l.vld || l.cancelled || !l.got || rst_start >= t) return;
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
    op.maint = maint_possible() || (n - last_maint < 40);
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
      TBL_EM_LEARNQ: begin
        op.owned = 1'b1;
        op.tbl   = 3;
      end
      TBL_EM_CFG: begin
        op.owned = 1'b1;
        op.tbl   = 4;
      end
      default: op.owned = 1'b0;
    endcase
    if (op.owned && op.tbl < 3) begin
      op.exp_err = (op.index >= model.depth(op.tbl));
      if (op.wr && op.wdata[75] && !model.dest_ok(em_dest_t'(op.wdata[11:0]))) begin
        op.exp_err = 1'b1;
      end
    end else if (op.owned) begin
      op.exp_err = (op.index != 0) || (op.tbl == 3 && op.wr) ||
          (op.tbl == 4 && op.wr && op.wdata[1:0] == 2'd3);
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
    if (ta_cur == null && ta_q.size() > 0 && n > ta_last_rsp && n >= ta_q[0].not_before) begin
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
    end else if (op.wr && op.tbl < 3) begin
      // Executed two cycles before its answer: the cycle after its request unless a
      // maintenance slot was at stage S or in its write cycle then (at most four cycles).
      longint x;
      x = n - 2;
      if (x > op.req_cyc + 1) n_ta_wr_late++;
      if (!op.maint && lat != 3) begin
        error($sformatf("write response %0d cycles after the request, expected 3", lat));
      end else if (lat < 3 || lat > 7) begin
        error($sformatf("write response %0d cycles after the request, expected 3 to 7", lat));
      end
      if (slot_known(x - 3) || slot_known(x - 4)) begin
        error(
            $sformatf(
            "table-access write executed in %0d with a maintenance slot of %0d/%0d", x, x - 3, x - 4
            ));
      end
      if (x > op.req_cyc + 1 && !slot_known(x - 4) && !slot_known(x - 5) && !aging_ever) begin
        error($sformatf("table-access write held to cycle %0d without a maintenance slot", x));
      end
    end else if (op.wr || op.tbl >= 2) begin
      if (lat != 3) begin
        error($sformatf(
              "%s response %0d cycles after the request, expected 3",
              op.wr ? "write" : "CAM/learn-queue/configuration read",
              lat
              ));
      end
    end else begin
      if (op.serve_cyc < 0) begin
        error($sformatf("bucket read answered in cycle %0d before any free lookup slot", n));
      end else if (n != op.serve_cyc + 2 && !(op.maint && n > op.serve_cyc + 2)) begin
        error($sformatf(
              "bucket read answered in cycle %0d, expected %0d (first free slot %0d)",
              n,
              op.serve_cyc + 2,
              op.serve_cyc
              ));
      end
      if (!op.deaf && lat > 21 + op.stall_delay && !op.maint) begin
        error($sformatf(
              "bucket read took %0d cycles under lookups, bound %0d", lat, 21 + op.stall_delay));
      end
      if (lat > 4) n_reads_full++;
      if (lat > max_rd_lat) max_rd_lat = lat;
    end
    if (op.wr && op.tbl < 3) begin
      model_write(n - 2, op.tbl, op.index, em_entry_t'(op.wdata[75:0]), SRC_TA);
      n_writes++;
    end
    if (op.wr && op.tbl == 4) cfg_write(n - 2, op.wdata);
    if (!op.wr && op.tbl == 3) begin
      lq_rd_at[n-2] = op;
      return;
    end
    if (!op.wr && op.tbl == 4) begin
      logic [127:0] d;
      cfg_rec_t cf;
      cf = cfg_at(n - 3);
      d = '0;
      d[1:0] = 2'(cf.mode);
      d[2] = cf.age_en;
      d[3] = cf.age_ntf;
      d[31:16] = 16'(cf.gap);
      d[63:32] = 32'(cf.period);
      d[71:64] = 8'(cf.ntf);
      d[103:96] = op.rdata[103:96];
      d[127:112] = op.rdata[127:112];
      if (op.rdata !== d) begin
        error($sformatf(
              "TBL_EM_CFG read: got %032x, expected %032x (LQ_FILL, AGE_SWEEPS %s)",
              op.rdata,
              d,
              "as read"
              ));
      end
      cfg_rd_at[n-2] = op;
      return;
    end
    if (op.wr) return;
    n_reads++;
    op.exp_rdata = model.rdata_at(op.tbl, op.index, n - 3);
    // The sweeper clears hit bits in slots the bench does not see: not compared with aging.
    if (aging_ever) op.exp_rdata[127] = op.rdata[127];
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
    else if (op.exp_rdata[75]) n_reads_hit0++;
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
    if (maint_possible()) last_maint = n;
    if (ta_cur != null && n - last_maint < 8) ta_cur.maint = 1'b1;
    if (n - last_maint < 40 || (ta_cur != null && ta_cur.maint)) begin
      // A learn entry or an aging visit also claims slots; which of them waits is not seen
      // from outside. Checked: a one-cycle pulse; honoured.
      if (vif.ta_stall) begin
        n_stalls++;
        if (last_stall == n - 1) error("o_ta_stall high for more than one cycle");
        last_stall = n;
        if (!deaf) idle_at[n+stall_delay] = 1'b1;
      end
      return;
    end
    if (vif.ta_stall) begin
      n_stalls++;
      if (!waiting) error("o_ta_stall without a waiting bucket read or maintenance slot");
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

  // Wait until the learn engine has taken every queued entry (hardware mode), up to max
  // cycles; the queue model is five cycles behind.
  task wait_lq_empty(int unsigned max, string what);
    int unsigned k;
    int unsigned lp;
    lp = learn_pct;
    learn_pct = 0;  // no new learn events meanwhile
    k = 0;
    while ((lq.size() > 0 || k < 12) && k < max) begin
      tick();
      k++;
    end
    if (lq.size() > 0) begin
      error($sformatf(
            "%s: learn queue still holds %0d entries after %0d cycles", what, lq.size(), max));
    end
    learn_pct = lp;
  endtask

  // Let every lookup in flight come out and be compared.
  task drain();
    bit en;
    en = lkp_enable;
    wait_ta();
    lkp_enable = 1'b0;
    ticks(14);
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
    $display(
        "em env: %0d TA writes (%0d held for a slot), %0d engine writes, %0d reads %s", n_writes,
        n_ta_wr_late, n_mnt_writes, n_reads,
        $sformatf(
            "(%0d behind lookups, max %0d cycles), hit bit 1/0 %0d/%0d, %0d error responses %s",
            n_reads_full, max_rd_lat, n_reads_hit1, n_reads_hit0, n_err_rsp,
            $sformatf("(max %0d cycles)", max_err_lat)));
    $display("em env: %0d stalls (%0d repeated), %0d idle slots left for them, %0d replaced %s",
             n_stalls, n_stall_repeat, n_gaps, n_replaced,
             $sformatf("requests, %0d hit-bit sets, %0d reads in the cycle of a write to the entry",
                       n_hitsets, n_read_same_wr));
    for (int s = 0; s < 2; s++) begin
      for (int t = 0; t < 3; t++) begin
        $display(
            "em env: coverage %s writes to %s, exec offset -1..+5: %0d %0d %0d %0d %0d %0d %0d",
            s == 0 ? "TA " : "ENG", t == 2 ? "CAM" : (t == 0 ? "T0 " : "T1 "), cov[s][t][0],
            cov[s][t][1], cov[s][t][2], cov[s][t][3], cov[s][t][4], cov[s][t][5], cov[s][t][6]);
      end
    end
    $display("em env: %0d lookups changed by writes in both t+1 and t+2, %0d resets", n_fwd_pair,
             n_resets);
    $display("em env: events insert/move/fail/qfull/dup/age-out %0d/%0d/%0d/%0d/%0d/%0d", n_evt[0],
             n_evt[1], n_evt[2], n_evt[3], n_evt[4], n_evt[5]);
    $display("em env: %0d learn events (model), %0d admitted, %0d dropped by the gap, %0d %s",
             n_learn_ev, n_admit, n_drop_gap, n_drop_full,
             $sformatf(
                 "by a full queue; interrupts fail/notify/age-out %0d/%0d/%0d; %0d learn-queue %s",
                 n_fail_irq, n_ntf_irq, n_age_irq, n_lq_reads, $sformatf("reads (%0d valid)",
                                                                         n_lq_reads_valid)));
  endfunction
endclass : ita_em_env
