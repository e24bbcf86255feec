// ita_bmqm_test_adm: admission with the dynamic thresholds (chapter "Buffer manager", Enqueue
// stage and admission), frame by frame with the scheduler stopped and the dispatcher stalled,
// so that the occupancy of every queue and the free cells are known exactly at each decision.
// The test's own model of the chapter's decision (occupancy, free cells, shared pool less the
// sum of the reserves, alpha as a shift, reserve, port limit) predicts each frame's and each
// copy's outcome; the scoreboard compares. Phases: a backlogged queue with alpha 1/4 (Lab-min)
// or 1/64 (Edge-switch) and a reserve grows until it is cut at its threshold; a queue closed
// to the shared pool (alpha code 12) takes frames up to its reserve only; two queues of one
// port under a port limit; multicast frames whose copies go to the cut queue, the limited
// port and free queues (per-copy drops counted as mc_qdrop / mc_drop, the other copies
// enqueued). The configuration is read back (TBL_BM_QADM, TBL_BM_PADM) and the reserve sum
// and shared pool checked in TBL_BM_ADM. At the end every setting returns to its reset value
// and the run drains and checks for leaks as every test does.
class ita_bmqm_test_adm extends ita_bmqm_test_base;
  int unsigned alpha[];  // per global queue (the test's copy of what it wrote)
  int unsigned resv[];
  int unsigned plim[];
  bit plim_en[];
  int occ_q[];  // cells per queue, per port, in the buffer
  int occ_p[];
  int used = 0;
  int unsigned n_cut[4] = '{0, 0, 0, 0};  // admission drops per phase
  int unsigned n_ok[4] = '{0, 0, 0, 0};  // admitted per phase
  int unsigned n_copy_cut = 0;
  int unsigned n_copy_ok = 0;

  function new(ita_bmqm_env env, int unsigned n_frames);
    super.new("adm", env, n_frames);
    alpha   = new[env.tq];
    resv    = new[env.tq];
    occ_q   = new[env.tq];
    plim    = new[CFG.NPORTS + 1];
    plim_en = new[CFG.NPORTS + 1];
    occ_p   = new[CFG.NPORTS + 1];
    lists   = 1;
  endfunction

  task set_q(int q, int unsigned a, int unsigned r);
    ita_bmqm_ta_item it;
    it = new(TBL_BM_QADM, q, 1, TA_DATA_W'((a & 'hf) | ((r & 'h7fff) << 4)));
    env.ta_access(it);
    if (it.err) error($sformatf("TBL_BM_QADM[%0d] write answered err", q));
    alpha[q] = a;
    resv[q] = r;
    it = new(TBL_BM_QADM, q);
    env.ta_access(it);
    if (it.err || (it.rdata != TA_DATA_W'((a & 'hf) | ((r & 'h7fff) << 4))))
      error($sformatf("TBL_BM_QADM[%0d] read back %0h", q, it.rdata));
  endtask

  task set_p(int p, bit en, int unsigned l);
    ita_bmqm_ta_item it;
    it = new(TBL_BM_PADM, p, 1, TA_DATA_W'((l & 'h7fff) | (int'(en) << 15)));
    env.ta_access(it);
    if (it.err) error($sformatf("TBL_BM_PADM[%0d] write answered err", p));
    plim[p]    = l;
    plim_en[p] = en;
    it = new(TBL_BM_PADM, p);
    env.ta_access(it);
    if (it.err || (it.rdata != TA_DATA_W'((l & 'h7fff) | (int'(en) << 15))))
      error($sformatf("TBL_BM_PADM[%0d] read back %0h", p, it.rdata));
  endtask

  function int unsigned resv_sum();
    int unsigned s;
    s = 0;
    foreach (resv[q]) s += resv[q];
    return s;
  endfunction

  // The chapter's decision for n cells to queue q, with F free cells.
  function bit admit(int q, int unsigned n, int f_free);
    int p;
    int s;
    int thr;
    bit dyn_ok;
    p = q / env.nq;
    s = (f_free > int'(resv_sum())) ? f_free - int'(resv_sum()) : 0;
    if (alpha[q] == 0) dyn_ok = 1;
    else if (alpha[q] <= 10) begin
      thr    = (alpha[q] >= 7) ? (s << (alpha[q] - 7)) : (s >> (7 - alpha[q]));
      dyn_ok = occ_q[q] < thr;
    end else dyn_ok = 0;
    return ((occ_q[q] + int'(n) <= int'(resv[q])) || dyn_ok) &&
        (!plim_en[p] || (occ_p[p] + int'(n) <= int'(plim[p])));
  endfunction

  function int unsigned rand_cells();
    if (env.ncells <= 256) return $urandom_range(1, 4);
    return $urandom_range(8, 30);
  endfunction

  function ita_bmqm_frame adm_frame(int unsigned n);
    ita_bmqm_frame f;
    int unsigned   len;
    len = n * CELL_B - $urandom_range(0, CELL_B - 1);
    if (len < 60) len = 60;
    f = new_frame(len, 1);
    f.desc_delay = $urandom_range(0, 20);
    return f;
  endfunction

  task wait_done(ita_bmqm_frame f);
    longint t0;
    t0 = env.vif.cyc;
    while (f.is_mc_kind() ? !((f.n_exp_req > 0) && (f.n_dec == f.n_exp_req)) : (f.t_adm < 0)) begin
      @(posedge env.vif.clk);
      if (env.vif.cyc - t0 > 20000) begin
        error($sformatf("%s: no outcome", f.str()));
        return;
      end
    end
    // Dropped frames' cells back through the walker before the next decision.
    env.wait_cycles(60);
  endtask

  // One unicast frame to queue q with its predicted outcome.
  task uc_one(int q, int ph);
    ita_bmqm_frame f;
    int unsigned   n;
    bit            ok;
    n = rand_cells();
    f = adm_frame(n);
    set_forward(f, q);
    n  = f.ncells();
    ok = admit(q, n, int'(env.ncells) - used - int'(n));
    f.exp_adm.push_back(ok ? DROP_NONE : DROP_ADMISSION);
    send(f);
    wait_done(f);
    if (ok) begin
      occ_q[q] += n;
      occ_p[q/env.nq] += n;
      used += n;
      n_ok[ph]++;
    end else begin
      n_cut[ph]++;
    end
  endtask

  task check_adm_state();
    ita_bmqm_ta_item it;
    int              f_free;
    it = new(TBL_BM_ADM, 0);
    env.ta_access(it);
    f_free = int'(env.ncells) - used;
    $display("ADM STATE free %0d reserve sum %0d shared %0d; model %0d %0d %0d", it.rdata[15:0],
             it.rdata[31:16], it.rdata[47:32], f_free, resv_sum(),
             (f_free > int'(resv_sum())) ? f_free - int'(resv_sum()) : 0);
    if (it.err || (int'(it.rdata[15:0]) != f_free) || (int'(it.rdata[31:16]) != int'(resv_sum())) ||
        (int'(it.rdata[47:32]) != ((f_free > int'(resv_sum())) ? f_free - int'(resv_sum()) : 0)))
      error("TBL_BM_ADM differs from the model");
  endtask

  task body();
    int            qa;
    int            qc;
    int            pl;
    int            q1;
    int            q2;
    int            qi;
    int            k;
    ita_bmqm_frame f;
    int unsigned   n;
    int            fr;
    int            q;
    int unsigned   ents[4];
    env.sched.stop = 1;
    env.disp.stall = 1;
    qi = 1 % env.nq;
    qa = 0 * env.nq + qi;
    qc = 1 * env.nq + (2 % env.nq);
    pl = 2;
    q1 = pl * env.nq;
    q2 = pl * env.nq + (env.nq - 1);
    set_q(qa, (env.ncells <= 256) ? 5 : 1, 4);
    set_q(qc, 12, (env.ncells <= 256) ? 6 : 40);
    set_p(pl, 1, (env.ncells <= 256) ? 10 : 80);
    env.wait_cycles(4);
    check_adm_state();
    // Phase 0: a backlogged queue, cut at its threshold.
    k = 0;
    while ((n_cut[0] < 3) && (k++ < 400)) uc_one(qa, 0);
    check_adm_state();
    // Phase 1: reserve only.
    k = 0;
    while ((n_cut[1] < 3) && (k++ < 100)) uc_one(qc, 1);
    // Phase 2: port limit over two queues of one port.
    k = 0;
    while ((n_cut[2] < 3) && (k++ < 100)) uc_one((k % 2) ? q1 : q2, 2);
    check_adm_state();
    // Phase 3: multicast copies to the cut queue, the limited port, a free queue, and the CPU
    // port (copy to CPU), in the replicator's copy order.
    ents[0] = mk_entry(0, 0, 5, 0, 0);
    ents[1] = mk_entry(pl, 1, 6, 0, 0);
    ents[2] = mk_entry(3, 0, 7, 1, 9);
    ents[3] = mk_entry(0, 1, 8, 0, 0);
    for (int i = 0; i < 4; i++) write_entry(i, ents[i]);
    for (int i = 0; i < 6; i++) begin
      n = rand_cells();
      f = adm_frame(n);
      n = f.ncells();
      f.set_src(1);
      f.desc.action    = ACT_GROUP;
      f.desc.rep_base  = 0;
      f.desc.rep_len   = 4;
      f.desc.excl_src  = 1;
      f.desc.mirror    = 0;
      f.desc.copy_cpu  = 1;
      f.desc.dst_queue = queue_t'(qi);
      fr = 0;
      for (int c = 0; c < 5; c++) begin
        int p;
        bit ok;
        p  = (c < 4) ? (ents[c] & 'hf) : CFG.NPORTS;
        q  = p * env.nq + qi;
        ok = admit(q, n, int'(env.ncells) - used - int'(n));
        f.exp_adm.push_back(ok ? DROP_NONE : DROP_ADMISSION);
        if (ok) begin
          occ_q[q] += n;
          occ_p[p] += n;
          fr = 1;
          n_copy_ok++;
        end else begin
          n_copy_cut++;
        end
      end
      send(f);
      wait_done(f);
      if (fr) used += n;
    end
    check_adm_state();
    // Back to the reset configuration; the scheduler and the dispatcher take the backlog.
    set_q(qa, 0, 0);
    set_q(qc, 0, 0);
    set_p(pl, 0, 0);
    env.sched.stop = 0;
    env.disp.stall = 0;
    wait_admitted();
  endtask

  virtual function void check_goals();
    $display("SUMMARY admission: cut queue %0d admitted %0d dropped, reserve-only %0d/%0d, %s",
             n_ok[0], n_cut[0], n_ok[1], n_cut[1], $sformatf("port limit %0d/%0d, copies %0d/%0d",
                                                             n_ok[2], n_cut[2], n_copy_ok,
                                                             n_copy_cut));
    require(n_ok[0] > 3 && n_cut[0] >= 3, "backlogged queue cut at its dynamic threshold");
    require(n_ok[1] > 0 && n_cut[1] >= 3, "queue closed to the shared pool, reserve only");
    require(n_ok[2] > 0 && n_cut[2] >= 3, "port limit over two queues");
    require(n_copy_ok > 0 && n_copy_cut > 0 && env.sb.n_mc_drop[int'(DROP_ADMISSION)] > 0,
            "copies admitted and dropped by admission (mc_drop DROP_ADMISSION)");
    require(env.sb.n_uc_stage_drop[int'(DROP_ADMISSION)] > 0,
            "unicast DROP_ADMISSION with its queue drop");
  endfunction
endclass : ita_bmqm_test_adm
