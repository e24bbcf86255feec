// ita_bmqm_sb: the model and scoreboard of the BM/QM testbench (specification, chapters
// "Buffer manager", "Multicast replicator" and "Queue manager").
//
// Join: every o_res_credit pulse is one join, in frame order: a join drop (error mark,
// ACT_DROP with its reason, buffer exhausted as the test predicts or either way where frees
// race), a multicast kind handed to the replicator, or a unicast request whose enqueue-stage
// outcome (o_enq, or DROP_ADMISSION / DROP_NO_DESCRIPTOR as the test's prediction and the
// descriptor count allow) comes 3 cycles after the join. The replicator model builds each
// multicast frame's copy list from the chapter; each copy's result, its enqueue fields and
// the replicator's events are checked in copy order. Drop events carry the reason and the
// counted length; queue drops and interrupt pulses go with exactly the drops that have them.
// Queues: the frames enqueued and not yet dequeue-requested per queue; a dequeue response
// QM_DEQ_LAT cycles after each request with the oldest of them (the enqueued one through the
// bypass), its enqueue timestamp and the events. Every cycle: o_q_pkts against the
// scheduler's count, o_pd_free against the descriptor model, the editor's events through the
// merge. Flow control: an upper bound of the cells in use, so runs that must not exhaust the
// buffer never place a frame that could. Exhaustion in the middle of a frame is counted from
// what table access showed (free cells before the frame, fewer than it needs; none while its
// record waited), not from the test's prediction.
class ita_bmqm_sb;
  typedef struct {
    longint        t;
    ita_bmqm_frame f;
    int            q;
  } deq_t;
  typedef struct {
    longint t;
    int     n;
    bit     rel;  // a released multicast frame (release queue), else a dropped frame
  } walk_t;

  virtual ita_tb_bmqm_if vif;
  ita_bmqm_sched sched;
  ita_bmqm_disp disp;
  int unsigned ncells_cfg;
  int unsigned npds;
  int unsigned nq;
  int unsigned qw;
  int unsigned tq;
  int unsigned deq_lat;
  bit flow_ctl = 1;  // never place a frame that could exhaust the buffer
  // Model state
  ita_bmqm_frame adm_q[$];  // placed, not yet admitted
  ita_bmqm_frame mq[][$];  // enqueued, not yet dequeue-requested
  deq_t dq[$];  // dequeue requests waiting for their response
  int live[int];  // cell -> frame id: cells of enqueued frames not freed
  int cells_ub = 0;
  walk_t walk[$];  // dropped frames' cells not yet known to be back
  longint adm_clear[$];  // requests of the TBL_BM_ADM reads with no final waiting
  int exp_pd_free;
  bit prev_deq_nb = 0;
  enq_req_t prev_enq;
  int prev_pd_free;
  longint last_join = -1;
  longint last_rd = -1000;
  longint last_mc_act = -1000;
  ita_bmqm_frame uc_q[$];  // joined unicast frames waiting for the enqueue stage's outcome
  // Multicast: frames handed to the replicator (o_mc_frm taken), expected copies in copy
  // order, copy requests taken (for BM's results), frames not yet released
  typedef struct {
    longint    t;
    mc_frame_t frm;
  } mc_hs_t;
  typedef struct {
    longint t;
    bit     none;
    bit     empty;
  } mc_req_t;
  mc_hs_t mc_hs[$];
  mc_req_t mc_req[$];
  ita_bmqm_frame exp_copies[$];
  ita_bmqm_frame mc_live[$];
  int pd_hist[$];  // free descriptors less this cycle's enqueue, newest first
  // Replicator events due in the next cycle: 0 none, 1 mc_copy, 2 mc_qdrop and mc_drop,
  // 3 mc_drop (DROP_EMPTY_GROUP)
  int unsigned pend_kind = 0;
  int pend_q;
  int unsigned pend_len;
  drop_reason_e pend_reason;
  // The replication list as written through TBL_MCR_LIST (zero after the init sweep)
  int unsigned rep[];
  longint last_progress = 0;
  // Statistics
  int unsigned errors = 0;
  int unsigned n_placed = 0;
  int unsigned n_enq = 0;
  int unsigned n_drop[64];
  int unsigned n_qdrop = 0;
  int unsigned n_deq = 0;
  int unsigned n_read = 0;
  int unsigned n_ped_pass = 0;
  int unsigned n_bypass = 0;
  // Frames that ran out of cells after some were allocated, seen through table access (free
  // cells before the frame, fewer than it needs; no free cell while its record waited), and
  // not enqueued; by the reason of their drop.
  int unsigned n_exh_mid = 0;
  int unsigned n_exh_mid_by[64];
  int unsigned n_err_multi = 0;  // error mark on a frame of two or more cells
  int unsigned n_err_mc = 0;  // ... of them multicast kinds
  int unsigned n_exh_mid_mc = 0;  // multicast kinds exhausted in their middle
  int unsigned n_mc_join_drop = 0;  // multicast kinds dropped at the join
  int unsigned n_uc_stage_drop[64];
  int unsigned n_mc_frames = 0;
  int unsigned n_mc_group = 0;
  int unsigned n_mc_res = 0;
  int unsigned n_copy_enq = 0;
  int unsigned n_mc_qdrop = 0;
  int unsigned n_mc_drop[64];
  int unsigned n_exp_list = 0;
  int unsigned n_exp_uni = 0;
  int unsigned n_exp_mir = 0;
  int unsigned n_exp_cpu = 0;
  int unsigned n_exp_empty = 0;
  int unsigned n_excl_src = 0;
  int unsigned n_excl_port = 0;
  int unsigned n_src_kept = 0;  // list entry of the ingress port kept (excl_src clear)
  int unsigned n_copy_read = 0;
  int unsigned j2e_n = 0;
  int unsigned j2e_min = 1000;
  int unsigned j2e_max = 0;
  int unsigned l2e_n = 0;
  int unsigned l2e_min = 1000;
  int unsigned l2e_max = 0;
  int unsigned l2e_f_n = 0;
  int unsigned l2e_f_min = 1000;
  int unsigned l2e_f_max = 0;
  // Latencies
  int unsigned d2e_n = 0;
  int unsigned d2e_min = 1000;
  int unsigned d2e_max = 0;
  int unsigned byp_n = 0;
  int unsigned byp_min = 1000;
  int unsigned byp_max = 0;
  int unsigned deq_min = 1000;
  int unsigned deq_max = 0;

  function new(virtual ita_tb_bmqm_if vif, int unsigned ncells, int unsigned npds,
               int unsigned nports, int unsigned nq, int unsigned deq_lat);
    this.vif        = vif;
    this.ncells_cfg = ncells;
    this.npds       = npds;
    this.nq         = nq;
    this.qw         = $clog2(nq);
    this.tq         = (nports + 1) * nq;
    this.deq_lat    = deq_lat;
    mq              = new[tq];
    foreach (n_drop[i]) n_drop[i] = 0;
    foreach (n_exh_mid_by[i]) n_exh_mid_by[i] = 0;
    foreach (n_uc_stage_drop[i]) n_uc_stage_drop[i] = 0;
    foreach (n_mc_drop[i]) n_mc_drop[i] = 0;
    rep = new[CFG.REP_ENTRIES];
    flush();
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= 40) $display("ERROR cycle %0d: %s", vif.cyc, msg);
  endfunction

  function void flush();
    adm_q.delete();
    foreach (mq[q]) mq[q].delete();
    dq.delete();
    live.delete();
    walk.delete();
    adm_clear.delete();
    cells_ub    = 0;
    exp_pd_free = npds;
    prev_deq_nb = 0;
    prev_enq    = '0;
    prev_pd_free = npds;
    last_join   = -1;
    uc_q.delete();
    mc_hs.delete();
    mc_req.delete();
    exp_copies.delete();
    mc_live.delete();
    pd_hist.delete();
    pend_kind = 0;
    foreach (rep[i]) rep[i] = 0;
  endfunction

  function int qid_of(int unsigned port, int unsigned qu);
    return (port << qw) | (qu & (nq - 1));
  endfunction

  function int qid_desc(ita_bmqm_frame f);
    return qid_of(f.desc.dst_port, f.desc.dst_queue);
  endfunction

  function bit idle();
    if (adm_q.size() != 0 || dq.size() != 0 || uc_q.size() != 0) return 0;
    if (exp_copies.size() != 0 || mc_live.size() != 0) return 0;
    foreach (mq[q]) if (mq[q].size() != 0) return 0;
    return 1;
  endfunction

  // Frames in flight: placed and not yet admitted, enqueued, dequeued or being read back.
  function bit in_flight();
    return !idle() || !disp.idle();
  endfunction

  // ----------------------------------------------------------------------------------------
  // Flow control
  // ----------------------------------------------------------------------------------------
  function bit can_place(ita_bmqm_frame f);
    return !flow_ctl || (cells_ub + int'(f.ncells()) <= int'(ncells_cfg));
  endfunction

  function void placed(ita_bmqm_frame f);
    adm_q.push_back(f);
    cells_ub += f.ncells();
    n_placed++;
  endfunction

  function bit wants_poll();
    return walk.size() > 0;
  endfunction

  // A released multicast frame waits in the flow control for a TBL_BM_ADM read first.
  function bit wants_adm_poll();
    foreach (walk[i]) if (walk[i].rel) return 1;
    return 0;
  endfunction

  // A TBL_BM_ADM read for the flow control (issued right before a TBL_BM_STATUS read): with
  // no final waiting, every frame that the model released before the read has its release in
  // the release queue or behind it a few cycles later (chapter "Buffer manager", Multicast
  // references: the final of a frame may take its update slot, and so its release, after the
  // frame's last dereference and the model's release; the push follows 2 cycles after).
  function void adm_polled(ita_bmqm_ta_item it);
    if (it.err) error("TBL_BM_ADM read answered with err");
    if (it.rdata[95:80] == 0) adm_clear.push_back(it.t_req);
  endfunction

  // A TBL_BM_STATUS read for the flow control.
  function void status_polled(ita_bmqm_ta_item it);
    ita_bm_pkg::bm_ta_status_t s;
    longint                    lim;
    s   = ita_bm_pkg::bm_ta_status_t'(it.rdata);
    // The latest TBL_BM_ADM read without a final waiting, at least 8 cycles before this read
    // (its response and the release push are in the queue counts by then).
    lim = -1;
    foreach (adm_clear[i]) if (adm_clear[i] + 8 <= it.t_req) lim = adm_clear[i];
    while (adm_clear.size() > 1 && adm_clear[1] <= lim) void'(adm_clear.pop_front());
    if (it.err) error("TBL_BM_STATUS read answered with err");
    if ((s.free_bank0 > ncells_cfg / 2) || (s.free_bank1 > ncells_cfg / 2) || !s.init_done) begin
      error($sformatf("TBL_BM_STATUS free %0d/%0d init %0d", s.free_bank0, s.free_bank1, s.init_done
            ));
    end
    // Nothing waits for the walker: the cells of every frame dropped before the access are
    // back in the free lists, and those of every multicast frame that the model released
    // before that TBL_BM_ADM read.
    if (s.walk_pending == 0) begin
      for (int i = walk.size() - 1; i >= 0; i--) begin
        if ((walk[i].t <= it.t_req) && (!walk[i].rel || (walk[i].t <= lim))) begin
          cells_ub -= walk[i].n;
          walk.delete(i);
        end
      end
    end
  endfunction

  // ----------------------------------------------------------------------------------------
  // Cells
  // ----------------------------------------------------------------------------------------
  function void cell_found(ita_bmqm_frame f, cell_ptr_t c);
    if (live.exists(int'(c))) begin
      error($sformatf("%s: cell %0d also belongs to frame %0d", f.str(), c, live[int'(c)]));
    end
    live[int'(c)] = f.id;
  endfunction

  // A cell of a multicast frame, learnt by a copy's read: no other frame may hold it.
  function void mc_cell_found(ita_bmqm_frame f, cell_ptr_t c);
    if (live.exists(int'(c)) && (live[int'(c)] != int'(f.id))) begin
      error($sformatf("%s: cell %0d also belongs to frame %0d", f.str(), c, live[int'(c)]));
    end
    live[int'(c)] = f.id;
    if (!f.mc_cells.exists(int'(c))) f.mc_cells[int'(c)] = 1;
  endfunction

  // The dispatcher's read that frees cell c was issued.
  function void cell_freed(ita_bmqm_frame f, cell_ptr_t c);
    if (live.exists(int'(c))) live.delete(int'(c));
  endfunction

  // Its response came: the cell is surely back.
  function void cell_returned();
    cells_ub--;
  endfunction

  // ----------------------------------------------------------------------------------------
  // Per cycle, before the bench drives: QM status
  // ----------------------------------------------------------------------------------------
  function void sample_status();
    if (!(vif.qm_init_done && vif.bm_init_done)) return;
    for (int q = 0; q < int'(tq); q++) begin
      if (int'(vif.q_pkts[q]) != sched.avail[q]) begin
        error(
            $sformatf(
            "o_q_pkts[%0d] = %0d, %0d enqueued and not requested", q, vif.q_pkts[q], sched.avail[q]
            ));
      end
    end
    if (int'(vif.pd_free) != exp_pd_free) begin
      error($sformatf("o_pd_free = %0d, model %0d", vif.pd_free, exp_pd_free));
      exp_pd_free = vif.pd_free;
    end
  endfunction

  // ----------------------------------------------------------------------------------------
  // Join, enqueue stage, replicator
  // ----------------------------------------------------------------------------------------
  // Every o_res_credit pulse is one join, in frame order (chapter "Buffer manager", Join):
  // a join drop (its event in the credit's cycle), a multicast frame handed to the replicator
  // (o_mc_frm taken in the join cycle, one cycle before the credit), or a unicast request to
  // the enqueue stage, whose outcome (o_enq, or a drop event with DROP_ADMISSION or
  // DROP_NO_DESCRIPTOR) comes 3 cycles after the join ("Enqueue stage and admission",
  // Pipeline). The copies of the replicator are checked against the model's copy list in
  // copy order: an enqueued copy (o_enq with mcast) is followed one cycle later by the
  // replicator's mc_copy event, a dropped one by mc_qdrop and mc_drop, a frame without any
  // copy request by one mc_drop with DROP_EMPTY_GROUP (chapter "Multicast replicator",
  // Admission per copy and counting).
  function bit is_stage_reason(int unsigned r);
    return (r == int'(DROP_ADMISSION)) || (r == int'(DROP_NO_DESCRIPTOR));
  endfunction

  // Free descriptors (QM's count less the enqueue of its cycle) in cycles t-k-2 .. t-k: a
  // decision output in cycle t-k was taken on one of them. lo: the least, hi: the most.
  function void pd_window(int k, output int lo, output int hi);
    lo = 1 << 30;
    hi = -1;
    for (int i = k; i < k + 3 && i < pd_hist.size(); i++) begin
      if (pd_hist[i] < lo) lo = pd_hist[i];
      if (pd_hist[i] > hi) hi = pd_hist[i];
    end
  endfunction

  // Is the observed outcome allowed by the prediction? exp: DROP_NONE (admitted by the
  // thresholds: enqueued, or DROP_NO_DESCRIPTOR where no descriptor was free) or
  // DROP_ADMISSION. k: cycles from the decision output to this sample.
  function bit outcome_ok(drop_reason_e exp, drop_reason_e obs, int k);
    int lo;
    int hi;
    pd_window(k, lo, hi);
    if (exp == DROP_ADMISSION) return obs == DROP_ADMISSION;
    if (obs == DROP_NONE) return hi > 0;
    if (obs == DROP_NO_DESCRIPTOR) return lo <= 0;
    return 0;
  endfunction

  function void sample_adm();
    enq_req_t      e;
    bit            busy;
    bit            stage_drop;
    bit            uc_enq;
    bit            join_drop;
    bit            qdrop_exp;
    bit            nopd_exp;
    int            av;
    ita_bmqm_frame f;
    e          = vif.enq;
    busy       = vif.drop_ped_busy;
    stage_drop = busy && vif.evt_drop_core.vld && is_stage_reason(vif.evt_drop_core.idx);
    uc_enq     = e.vld && !e.pkt.mcast;
    qdrop_exp  = 0;
    nopd_exp   = 0;
    join_drop  = 0;
    if (vif.rd_req.vld) last_rd = vif.cyc;
    if (vif.mc_copy.vld) last_mc_act = vif.cyc;
    if (vif.mc_frm.vld && vif.mc_frm_rdy) begin
      mc_hs.push_back('{t: vif.cyc, frm: vif.mc_frm});
      last_mc_act = vif.cyc;
    end
    sample_mc_res();
    sample_copies(nopd_exp);
    // Unicast outcome of the enqueue stage
    if (uc_enq || stage_drop) begin
      if (uc_enq && stage_drop) error("o_enq of a unicast frame with an enqueue-stage drop event");
      if (uc_q.size() == 0) begin
        error("unicast enqueue or enqueue-stage drop without a joined unicast frame");
      end else begin
        f = uc_q.pop_front();
        uc_outcome(f, e, uc_enq, qdrop_exp, nopd_exp);
      end
    end
    // Join
    if (vif.res_credit) begin
      join_one(busy && !stage_drop, qdrop_exp, join_drop);
    end
    if (busy && !stage_drop && !join_drop) error("BM drop event without a drop");
    if (vif.evt_qdrop.vld != qdrop_exp) begin
      error($sformatf("o_evt_qdrop.vld %0d, model %0d", vif.evt_qdrop.vld, qdrop_exp));
    end
    if (vif.irq_no_pd != nopd_exp) begin
      error($sformatf("o_irq_no_pd %0d, model %0d", vif.irq_no_pd, nopd_exp));
    end
    if (vif.irq_exhausted && !(join_drop && (vif.evt_drop_core.idx == int'(DROP_BUF_EXHAUSTED))))
      error("o_irq_exhausted without a DROP_BUF_EXHAUSTED drop");
    if (mc_hs.size() > 0 && mc_hs[0].t < vif.cyc - 1) begin
      error($sformatf("frame handed to the replicator in cycle %0d without its join", mc_hs[0].t));
      void'(mc_hs.pop_front());
    end
    av = int'(vif.pd_free) - int'(e.vld);
    pd_hist.push_front(av);
    if (pd_hist.size() > 8) void'(pd_hist.pop_back());
  endfunction

  local function void join_one(bit drop_seen, inout bit qdrop_exp, inout bit join_drop);
    ita_bmqm_frame f;
    drop_reason_e  exp;
    drop_reason_e  obs;
    bit            may_exh;
    bit            qexp;
    if (adm_q.size() == 0) begin
      error("join (o_res_credit) without a frame placed");
      return;
    end
    f = adm_q.pop_front();
    f.t_join = vif.cyc - 1;
    last_progress = vif.cyc;
    if (f.t_desc < 0 || f.t_desc >= vif.cyc)
      error($sformatf("%s joined before its descriptor", f.str()));
    if (f.t_last < 0 || f.t_last >= vif.cyc)
      error($sformatf("%s joined before its last word", f.str()));
    exp     = f.static_drop();
    may_exh = 0;
    if (exp == DROP_NONE) begin
      if (f.exh == ita_bmqm_frame::EXH_MUST) exp = DROP_BUF_EXHAUSTED;
      else if (f.exh == ita_bmqm_frame::EXH_MAY) may_exh = 1;
    end
    obs = drop_seen ? drop_reason_e'(vif.evt_drop_core.idx) : DROP_NONE;
    if (may_exh && (obs == DROP_BUF_EXHAUSTED)) exp = DROP_BUF_EXHAUSTED;
    f.prev_join = last_join;
    last_join   = vif.cyc;
    if (exp == DROP_NONE) begin
      if (drop_seen) begin
        error($sformatf("%s: join drop %s, expected none", f.str(), obs.name()));
        join_drop = 1;
      end
      if (f.is_mc_kind()) mc_join(f);
      else uc_q.push_back(f);
      return;
    end
    join_drop = 1;
    f.t_adm   = vif.cyc;
    f.drop    = obs;
    if (obs != exp) begin
      error($sformatf("%s: join outcome %s, expected %s", f.str(), obs.name(), exp.name()));
    end
    if (!vif.evt_drop_core.vld || (vif.evt_drop_core.bytes != len_t'(f.len))) begin
      error($sformatf(
            "%s: drop event vld %0d bytes %0d",
            f.str(),
            vif.evt_drop_core.vld,
            vif.evt_drop_core.bytes
            ));
    end
    // Queue drop: an exhausted frame of action ACT_FORWARD (mirrored or copied or not).
    qexp = (obs == DROP_BUF_EXHAUSTED) && (f.desc.action == ACT_FORWARD) && !f.err;
    if (qexp) begin
      qdrop_exp = 1;
      n_qdrop++;
      if ((int'(vif.evt_qdrop.idx) != qid_desc(f)) || (vif.evt_qdrop.bytes != len_t'(f.len))) begin
        error($sformatf(
              "%s: queue drop idx %0d bytes %0d", f.str(), vif.evt_qdrop.idx, vif.evt_qdrop.bytes));
      end
    end
    if (vif.irq_exhausted != (obs == DROP_BUF_EXHAUSTED)) begin
      error($sformatf("%s (%s): o_irq_exhausted %0d", f.str(), obs.name(), vif.irq_exhausted));
    end
    n_drop[int'(obs)]++;
    if (f.is_mc_kind()) n_mc_join_drop++;
    if (f.err && f.ncells() > 1) n_err_multi++;
    if (f.err && f.is_mc_kind() && f.ncells() > 1) n_err_mc++;
    if ((f.free_before > 0) && (int'(f.ncells()) > f.free_before) && f.free0_seen) begin
      n_exh_mid++;
      n_exh_mid_by[int'(obs)]++;
      if (f.is_mc_kind()) n_exh_mid_mc++;
    end
    walk.push_back('{t: vif.cyc, n: f.ncells(), rel: 0});
  endfunction

  local function void uc_outcome(ita_bmqm_frame f, enq_req_t e, bit enq, inout bit qdrop_exp,
                                 inout bit nopd_exp);
    drop_reason_e exp;
    drop_reason_e obs;
    int unsigned  lat;
    lat = vif.cyc - f.t_join;
    if (lat < j2e_min) j2e_min = lat;
    if (lat > j2e_max) j2e_max = lat;
    j2e_n++;
    f.t_adm = vif.cyc;
    last_progress = vif.cyc;
    exp = (f.exp_adm.size() > 0) ? f.exp_adm[0] : DROP_NONE;
    obs = enq ? DROP_NONE : drop_reason_e'(vif.evt_drop_core.idx);
    // The decision was registered in this cycle (k = 0: its inputs are of the cycles before).
    if (!outcome_ok(exp, obs, 0)) begin
      error($sformatf("%s: enqueue stage outcome %s, model %s", f.str(), obs.name(), exp.name()));
    end
    f.drop = obs;
    if (enq) begin
      check_enq(f, e);
      return;
    end
    n_drop[int'(obs)]++;
    n_uc_stage_drop[int'(obs)]++;
    if (vif.evt_drop_core.bytes != len_t'(f.len)) begin
      error($sformatf("%s: drop event bytes %0d", f.str(), vif.evt_drop_core.bytes));
    end
    qdrop_exp = 1;
    n_qdrop++;
    if ((int'(vif.evt_qdrop.idx) != qid_desc(f)) || (vif.evt_qdrop.bytes != len_t'(f.len))) begin
      error($sformatf(
            "%s: queue drop idx %0d bytes %0d", f.str(), vif.evt_qdrop.idx, vif.evt_qdrop.bytes));
    end
    if (obs == DROP_NO_DESCRIPTOR) nopd_exp = 1;
    walk.push_back('{t: vif.cyc, n: f.ncells(), rel: 0});
  endfunction

  local function void check_enq(ita_bmqm_frame f, enq_req_t e);
    qm_pkt_t p;
    string   m;
    p = e.pkt;
    m = "";
    if (e.port != f.desc.dst_port || e.queue != f.desc.dst_queue) m = {m, " destination"};
    if (p.ncells != CELL_W'(f.ncells())) m = {m, $sformatf(" ncells %0d", p.ncells)};
    if (p.len != len_t'(f.len)) m = {m, $sformatf(" len %0d", p.len)};
    if (p.mcast) m = {m, " mcast"};
    if (p.rw != f.desc.rw) m = {m, " rw"};
    if (p.present != f.desc.present) m = {m, " present"};
    if (p.off != f.desc.off) m = {m, " off"};
    if (p.src_port != f.desc.src_port) m = {m, " src_port"};
    if (p.trap_reason != f.desc.trap_reason) m = {m, " trap_reason"};
    if (p.drop_reason != f.desc.drop_reason) m = {m, " drop_reason"};
    if (p.trace != f.desc.trace || p.trace_id != f.desc.trace_id) m = {m, " trace"};
    if (p.ts_in != f.desc.ts) m = {m, " ts_in"};
    if (32'(p.head) >= ncells_cfg) m = {m, $sformatf(" head %0d", p.head)};
    if (m != "") error($sformatf("%s: enqueue fields differ:%s", f.str(), m));
    f.enq      = e;
    f.enqueued = 1;
    cell_found(f, p.head);
    mq[qid_desc(f)].push_back(f);
    n_enq++;
    // Descriptor to enqueue, where the frame was written well before its descriptor, every
    // earlier frame joined before it and the replicator sent nothing to the enqueue stage.
    // The join also waits for room in the walk queue (chapter "Buffer manager", Join): only
    // frames joined while fewer earlier dropped frames than the walk queue holds may still
    // have been in it (the others confirmed back through TBL_BM_STATUS) are counted.
    if ((f.t_desc >= f.t_last + 64) && (f.prev_join < f.t_desc) &&
        (last_mc_act < f.t_desc - 2) && walk_room_at(
            f.t_join
        )) begin
      d2e_n++;
      if (f.t_adm - f.t_desc < d2e_min) d2e_min = f.t_adm - f.t_desc;
      if (f.t_adm - f.t_desc > d2e_max) d2e_max = f.t_adm - f.t_desc;
    end
    // Last word to enqueue, where the descriptor came well before, every earlier frame joined
    // before the last word and no cell read could hold a write back.
    if ((f.t_desc + 16 < f.t_first) && (f.prev_join < f.t_last) && (last_rd < f.t_last - 8) &&
        (last_mc_act < f.t_last - 8)) begin
      if (f.flush) begin
        l2e_f_n++;
        if (f.t_adm - f.t_last < l2e_f_min) l2e_f_min = f.t_adm - f.t_last;
        if (f.t_adm - f.t_last > l2e_f_max) l2e_f_max = f.t_adm - f.t_last;
      end else begin
        l2e_n++;
        if (f.t_adm - f.t_last < l2e_min) l2e_min = f.t_adm - f.t_last;
        if (f.t_adm - f.t_last > l2e_max) l2e_max = f.t_adm - f.t_last;
      end
    end
  endfunction

  // Fewer dropped frames from before cycle t whose cells may still wait for the walker than
  // the walk queue holds: the walk queue had room at t.
  function bit walk_room_at(longint t);
    int unsigned n;
    n = 0;
    foreach (walk[i]) if (!walk[i].rel && (walk[i].t <= t)) n++;
    return n < SPEC_WALK_D;
  endfunction

  // ----------------------------------------------------------------------------------------
  // Replicator model (chapter "Multicast replicator", Candidates and copy order)
  // ----------------------------------------------------------------------------------------
  // Outer-tag operation of a copy (shared package rule as the chapters describe it: tagged
  // ingress to an untagged egress pops, untagged to tagged pushes, a priority tag (VID 0) to
  // a tagged egress rewrites, otherwise none).
  static function vlan_op_e model_vop(bit has_tag, int unsigned vid, bit untagged);
    if (has_tag && untagged) return VOP_POP;
    if (!has_tag && !untagged) return VOP_PUSH;
    if (has_tag && vid == 0) return VOP_REWRITE;
    return VOP_NONE;
  endfunction

  local function ita_bmqm_frame add_copy(ita_bmqm_frame f, int unsigned port, int unsigned qu,
                                         rewrite_t rw, trap_reason_e tr);
    ita_bmqm_frame c;
    qm_pkt_t       p;
    c                = f.make_copy(f.n_exp_req);
    c.desc.dst_port  = port_t'(port);
    c.desc.dst_queue = queue_t'(qu);
    p                = '0;
    p.head           = f.mc_head;
    p.ncells         = CELL_W'(f.ncells());
    p.len            = len_t'(f.len);
    p.mcast          = 1'b1;
    p.rw             = rw;
    p.present        = f.desc.present;
    p.off            = f.desc.off;
    p.src_port       = f.desc.src_port;
    p.trap_reason    = tr;
    p.drop_reason    = DROP_NONE;
    p.trace          = f.desc.trace;
    p.trace_id       = f.desc.trace_id;
    p.ts_in          = f.desc.ts;
    c.exp_pkt        = p;
    if (f.exp_adm.size() > int'(f.n_exp_req)) c.exp_adm.push_back(f.exp_adm[f.n_exp_req]);
    f.n_exp_req++;
    exp_copies.push_back(c);
    return c;
  endfunction

  function void build_copies(ita_bmqm_frame f);
    ita_bmqm_frame c;
    rewrite_t      rw;
    int unsigned   a;
    int unsigned   ent;
    int unsigned   port;
    int unsigned   cpu;
    trap_reason_e  tr;
    cpu = CFG.NPORTS;
    f.n_exp_req = 0;
    f.n_cand = 0;
    if (f.desc.action == ACT_GROUP) begin
      for (int unsigned i = 0; i < int'(f.desc.rep_len); i++) begin
        a    = (int'(f.desc.rep_base) + i) % CFG.REP_ENTRIES;
        ent  = rep[a];
        port = ent & 'hf;
        f.n_cand++;
        if (port > cpu) begin
          n_excl_port++;
          continue;
        end
        if (f.desc.excl_src && (port == int'(f.desc.src_port))) begin
          n_excl_src++;
          continue;
        end
        if (!f.desc.excl_src && (port == int'(f.desc.src_port))) n_src_kept++;
        rw = f.desc.rw;
        // Tag VID: 0 for a priority-tagged frame (prio_tag), else the ingress VID.
        rw.vlan_op =
            model_vop(f.desc.present[HDR_VLAN0], f.desc.prio_tag ? 0 : f.desc.vid, (ent >> 4) & 1);
        rw.vlan_vid = vid_t'((ent >> 5) & 'hfff);
        rw.routed = (ent >> 17) & 1;
        rw.nhop = nhop_t'((ent >> 18) & 'hfff);
        rw.trap_hdr = (port == cpu);
        c = add_copy(f, port, f.desc.dst_queue, rw, TRAP_NONE);
        n_exp_list++;
      end
    end else begin
      tr = (f.desc.trap_reason == TRAP_COPY) ? TRAP_NONE : f.desc.trap_reason;
      c  = add_copy(f, f.desc.dst_port, f.desc.dst_queue, f.desc.rw, tr);
      n_exp_uni++;
    end
    if (f.desc.mirror) begin
      rw = '0;
      rw.trap_hdr = (int'(f.desc.mir_port) == cpu);
      c = add_copy(f, f.desc.mir_port, f.desc.mir_queue, rw, TRAP_NONE);
      n_exp_mir++;
    end
    if (f.desc.copy_cpu) begin
      rw = '0;
      rw.trap_hdr = 1'b1;
      c = add_copy(f, cpu, f.desc.dst_queue, rw, f.desc.trap_reason);
      n_exp_cpu++;
    end
    if (f.n_exp_req == 0) begin
      c = f.make_copy(0);
      c.cand_empty = 1;
      f.cand_empty = 1;
      f.n_exp_req = 1;
      exp_copies.push_back(c);
      n_exp_empty++;
    end
  endfunction

  local function void mc_join(ita_bmqm_frame f);
    mc_frame_t m;
    string     s;
    if ((mc_hs.size() == 0) || (mc_hs[0].t != vif.cyc - 1)) begin
      error($sformatf("%s: multicast join without o_mc_frm taken in the join cycle", f.str()));
      return;
    end
    m = mc_hs.pop_front().frm;
    s = "";
    if (m.ncells != CELL_W'(f.ncells())) s = {s, $sformatf(" ncells %0d", m.ncells)};
    if (m.len != len_t'(f.len)) s = {s, $sformatf(" len %0d", m.len)};
    if (m.desc != f.desc) s = {s, " descriptor"};
    if (32'(m.head) >= ncells_cfg) s = {s, $sformatf(" head %0d", m.head)};
    if (s != "") error($sformatf("%s: frame to the replicator differs:%s", f.str(), s));
    f.mc_head = m.head;
    mc_cell_found(f, m.head);
    n_mc_frames++;
    if (f.desc.action == ACT_GROUP) n_mc_group++;
    build_copies(f);
    mc_live.push_back(f);
  endfunction

  // BM's results to the replicator: one per request taken, 3 cycles later, in order.
  local function void sample_mc_res();
    mc_copy_res_t r;
    mc_req_t      q;
    r = vif.mc_res;
    if (r.vld) begin
      if (mc_req.size() == 0) begin
        error("o_mc_res without a copy request");
      end else begin
        q = mc_req.pop_front();
        if (q.t + SPEC_MC_RES_LAT != vif.cyc) begin
          error($sformatf(
                "o_mc_res %0d cycles after its request (specification %0d)",
                vif.cyc - q.t,
                SPEC_MC_RES_LAT
                ));
        end
        if (q.none && (r.enq || (r.drop != q.empty))) begin
          error($sformatf(
                "result of a none request: enq %0d drop %0d (empty %0d)", r.enq, r.drop, q.empty));
        end
        if (!q.none && (r.enq == r.drop)) error("result of a copy request neither enq nor drop");
        n_mc_res++;
      end
    end else if (mc_req.size() > 0 && mc_req[0].t + SPEC_MC_RES_LAT <= vif.cyc) begin
      error($sformatf(
            "no o_mc_res %0d cycles after the request of cycle %0d", SPEC_MC_RES_LAT, mc_req[0].t));
      void'(mc_req.pop_front());
    end
    if (vif.mc_copy.vld && vif.mc_copy_rdy) begin
      mc_req.push_back('{t: vif.cyc, none: vif.mc_copy.none, empty: vif.mc_copy.empty});
    end
  endfunction

  // Copy outcomes, in the cycle of BM's result (o_mc_res): an enqueued copy is on o_enq in
  // that cycle; the replicator's events of each outcome follow one cycle later (checked in
  // the next call against pend_*).
  local function void sample_copies(inout bit nopd_exp);
    mc_copy_res_t  r;
    bit            c_enq;
    ita_bmqm_frame c;
    ita_bmqm_frame f;
    drop_reason_e  obs;
    drop_reason_e  exp;
    int            q;
    string         m;
    qm_pkt_t       p;
    check_mc_events();
    r     = vif.mc_res;
    c_enq = vif.enq.vld && vif.enq.pkt.mcast;
    if (r.vld && r.drop && (r.reason == DROP_NO_DESCRIPTOR)) nopd_exp = 1;
    if (c_enq && !(r.vld && r.enq)) error("copy (mcast) on o_enq without an enq result");
    if (r.vld && r.enq && !c_enq) error("enq result without the copy on o_enq");
    if (!r.vld || (!r.enq && !r.drop)) return;  // no result, or the result of a none request
    if (exp_copies.size() == 0) begin
      error($sformatf(
            "copy result (enq %0d drop %0d reason %0d) without an expected copy",
            r.enq,
            r.drop,
            r.reason
            ));
      return;
    end
    c = exp_copies.pop_front();
    f = c.parent;
    last_progress = vif.cyc;
    f.n_dec++;
    pend_len = f.len;
    if (c.cand_empty) begin
      if (!r.drop || (r.reason != DROP_EMPTY_GROUP)) begin
        error($sformatf(
              "%s: every candidate excluded: result enq %0d drop %0d reason %0d",
              f.str(),
              r.enq,
              r.drop,
              r.reason
              ));
      end
      pend_kind   = 3;
      pend_reason = DROP_EMPTY_GROUP;
      n_mc_drop[int'(DROP_EMPTY_GROUP)]++;
      mc_release_check(f);
      return;
    end
    q = qid_of(c.desc.dst_port, c.desc.dst_queue);
    exp = (c.exp_adm.size() > 0) ? c.exp_adm[0] : DROP_NONE;
    pend_q = q;
    if ((int'(r.qid) != q) || (r.bytes != len_t'(f.len))) begin
      error(
          $sformatf(
          "%s copy %0d: result qid %0d bytes %0d, model %0d", f.str(), c.copy_no, r.qid, r.bytes, q
          ));
    end
    if (r.enq) begin
      obs = DROP_NONE;
      p   = vif.enq.pkt;
      m   = "";
      if ((vif.enq.port != c.desc.dst_port) || (vif.enq.queue != c.desc.dst_queue)) begin
        m = {m, $sformatf(" destination %0d/%0d", vif.enq.port, vif.enq.queue)};
      end
      p.ts_enq = c.exp_pkt.ts_enq;
      if (p.head != c.exp_pkt.head) m = {m, " head"};
      if (p.rw != c.exp_pkt.rw) begin
        m = {
          m,
          $sformatf(
              " rw %0h (model %0h, descriptor vid %0d present %0h)",
              p.rw,
              c.exp_pkt.rw,
              f.desc.vid,
              f.desc.present
          )
        };
      end
      if (p.trap_reason != c.exp_pkt.trap_reason) m = {m, " trap_reason"};
      if (p != c.exp_pkt) m = {m, " fields"};
      if (m != "") begin
        error($sformatf(
              "%s copy %0d to %0d/%0d: enqueue differs:%s",
              f.str(),
              c.copy_no,
              c.desc.dst_port,
              c.desc.dst_queue,
              m
              ));
      end
      c.enq = vif.enq;
      c.enqueued = 1;
      c.t_adm = vif.cyc;
      mq[q].push_back(c);
      f.n_cenq++;
      n_copy_enq++;
      pend_kind = 1;
    end else begin
      obs = r.reason;
      pend_kind = 2;
      pend_reason = obs;
      n_mc_drop[int'(obs)]++;
      n_mc_qdrop++;
    end
    if (!outcome_ok(exp, obs, 0)) begin
      error($sformatf(
            "%s copy %0d to queue %0d: outcome %s, model %s",
            f.str(),
            c.copy_no,
            q,
            obs.name(),
            exp.name()
            ));
    end
    mc_release_check(f);
  endfunction

  // The replicator's events one cycle after each result (chapter "Multicast replicator",
  // Admission per copy and counting).
  local function void check_mc_events();
    bit e_copy;
    bit e_qdrop;
    bit e_drop;
    e_copy  = (pend_kind == 1);
    e_qdrop = (pend_kind == 2);
    e_drop  = (pend_kind == 2) || (pend_kind == 3);
    if ((vif.evt_mc_copy.vld != e_copy) || (vif.evt_mc_qdrop.vld != e_qdrop) ||
        (vif.evt_mc_drop.vld != e_drop)) begin
      error($sformatf(
            "replicator events copy %0d qdrop %0d drop %0d, model %0d %0d %0d",
            vif.evt_mc_copy.vld,
            vif.evt_mc_qdrop.vld,
            vif.evt_mc_drop.vld,
            e_copy,
            e_qdrop,
            e_drop
            ));
    end else begin
      if (e_copy && ((int'(vif.evt_mc_copy.idx) != pend_q) ||
                     (vif.evt_mc_copy.bytes != len_t'(pend_len))))
        error($sformatf(
              "mc_copy idx %0d bytes %0d, model %0d/%0d",
              vif.evt_mc_copy.idx,
              vif.evt_mc_copy.bytes,
              pend_q,
              pend_len
              ));
      if (e_qdrop && ((int'(vif.evt_mc_qdrop.idx) != pend_q) ||
                      (vif.evt_mc_qdrop.bytes != len_t'(pend_len))))
        error($sformatf(
              "mc_qdrop idx %0d bytes %0d, model %0d/%0d",
              vif.evt_mc_qdrop.idx,
              vif.evt_mc_qdrop.bytes,
              pend_q,
              pend_len
              ));
      if (e_drop && ((vif.evt_mc_drop.idx != int'(pend_reason)) ||
                     (vif.evt_mc_drop.bytes != len_t'(pend_len))))
        error($sformatf(
              "mc_drop idx %0d bytes %0d, model %0d/%0d",
              vif.evt_mc_drop.idx,
              vif.evt_mc_drop.bytes,
              pend_reason,
              pend_len
              ));
    end
    if (vif.irq_mcr_drop != e_drop) error("IRQ_MCR_DROP pulse not with mc_drop");
    pend_kind = 0;
  endfunction

  // A multicast frame whose every copy was decided and every enqueued copy read back: its
  // cells go back (reference count zero with the final).
  function void mc_release_check(ita_bmqm_frame f);
    if (f.released || (f.n_dec != f.n_exp_req) || (f.n_cread != f.n_cenq)) return;
    f.released = 1;
    walk.push_back('{t: vif.cyc, n: f.ncells(), rel: 1});
    foreach (f.mc_cells[c]) if (live.exists(c) && live[c] == int'(f.id)) live.delete(c);
    if (live.exists(int'(f.mc_head)) && live[int'(f.mc_head)] == int'(f.id))
      live.delete(int'(f.mc_head));
    foreach (mc_live[i]) begin
      if (mc_live[i] == f) begin
        mc_live.delete(i);
        break;
      end
    end
  endfunction

  // ----------------------------------------------------------------------------------------
  // QM: events, dequeue responses
  // ----------------------------------------------------------------------------------------
  function void sample_qm();
    deq_t     d;
    deq_rsp_t r;
    qm_pkt_t  exp;
    if (vif.evt_enq.vld != prev_enq.vld) begin
      error($sformatf(
            "o_evt_enq.vld %0d one cycle after o_enq.vld %0d", vif.evt_enq.vld, prev_enq.vld));
    end else if (prev_enq.vld && ((int'(vif.evt_enq.idx) != qid_of(
            prev_enq.port, prev_enq.queue
        )) || (vif.evt_enq.bytes != prev_enq.pkt.len))) begin
      error($sformatf("o_evt_enq idx %0d bytes %0d", vif.evt_enq.idx, vif.evt_enq.bytes));
    end
    if (dq.size() > 0 && dq[0].t + deq_lat < vif.cyc) begin
      error($sformatf("no dequeue response to the request of cycle %0d", dq[0].t));
      void'(dq.pop_front());
    end
    r = vif.deq_rsp;
    if (vif.evt_deq.vld != r.vld) error("o_evt_deq not with the dequeue response");
    if (!r.vld) begin
      if (dq.size() > 0 && dq[0].t + deq_lat == vif.cyc) begin
        error($sformatf(
              "no dequeue response %0d cycles after the request of cycle %0d", deq_lat, dq[0].t));
        void'(dq.pop_front());
      end
      return;
    end
    if (dq.size() == 0) begin
      error("dequeue response without a request");
      return;
    end
    d = dq.pop_front();
    if (vif.cyc - d.t < deq_min) deq_min = vif.cyc - d.t;
    if (vif.cyc - d.t > deq_max) deq_max = vif.cyc - d.t;
    if (d.t + deq_lat != vif.cyc) begin
      error($sformatf(
            "dequeue response %0d cycles after its request (specification %0d)",
            vif.cyc - d.t,
            deq_lat
            ));
    end
    exp        = d.f.enq.pkt;
    exp.ts_enq = ts_t'(d.f.t_adm);
    if ((r.port != d.f.enq.port) || (r.queue != d.f.enq.queue) || (r.pkt != exp)) begin
      error($sformatf(
            "dequeue of queue %0d: port %0d queue %0d head %0d len %0d ts_enq %0d, %s %s",
            d.q,
            r.port,
            r.queue,
            r.pkt.head,
            r.pkt.len,
            r.pkt.ts_enq,
            "expected",
            $sformatf(
                "%s head %0d ts_enq %0d", d.f.str(), exp.head, exp.ts_enq
            )
            ));
    end
    if ((int'(vif.evt_deq.idx) != d.q) || (vif.evt_deq.bytes != len_t'(d.f.len))) begin
      error($sformatf(
            "o_evt_deq idx %0d bytes %0d, expected %0d/%0d",
            vif.evt_deq.idx,
            vif.evt_deq.bytes,
            d.q,
            d.f.len
            ));
    end
    if (d.f.same_cycle_deq && (d.f.t_deq == d.f.t_adm)) begin
      byp_n++;
      if (vif.cyc - d.f.t_adm < byp_min) byp_min = vif.cyc - d.f.t_adm;
      if (vif.cyc - d.f.t_adm > byp_max) byp_max = vif.cyc - d.f.t_adm;
    end
    d.f.t_rsp = vif.cyc;
    n_deq++;
    last_progress = vif.cyc;
    disp.push(d.f, d.f.enq.port);
  endfunction

  // The scheduler dequeues queue q in this cycle (same: the enqueue of this cycle is to q,
  // before: packets q held before this cycle).
  function void deq_issued(int q, bit same, int n_before);
    ita_bmqm_frame f;
    if (mq[q].size() == 0) begin
      error($sformatf("model: dequeue of queue %0d with no frame", q));
      return;
    end
    f = mq[q].pop_front();
    f.t_deq = vif.cyc;
    if (same && n_before == 0) begin
      f.same_cycle_deq = 1;
      n_bypass++;
      if (f.t_adm != vif.cyc) error("model: bypass dequeue of a frame not enqueued now");
    end
    dq.push_back('{t: vif.cyc, f: f, q: q});
  endfunction

  // Descriptor model, at the end of the cycle: an enqueue that does not bypass takes one,
  // a dequeue that does not bypass returns one a cycle after its request, and o_pd_free
  // shows each change one cycle later.
  function void end_cycle();
    bit store;
    bit deq_nb;
    store        = vif.enq.vld && !(sched.deq_vld && sched.deq_bypass);
    deq_nb       = sched.deq_vld && !sched.deq_bypass;
    exp_pd_free  = exp_pd_free - int'(store) + int'(prev_deq_nb);
    prev_deq_nb  = deq_nb;
    prev_enq     = vif.enq;
    prev_pd_free = vif.pd_free;
  endfunction

  // After the bench drove this cycle: the editor's events through BM's merge.
  function void sample_comb();
    if (vif.drop_ped_busy) return;  // BM's own drop, checked with the admission
    if (vif.evt_drop_ped.vld) begin
      if (vif.evt_drop_core != vif.evt_drop_ped) begin
        error($sformatf(
              "editor drop event not passed: got vld %0d idx %0d bytes %0d",
              vif.evt_drop_core.vld,
              vif.evt_drop_core.idx,
              vif.evt_drop_core.bytes
              ));
      end else begin
        n_ped_pass++;
      end
    end else if (vif.evt_drop_core.vld) begin
      error("o_evt_drop_core without a drop");
    end
  endfunction

  function void frame_read(ita_bmqm_frame f, int unsigned port);
    n_read++;
    if (f.mc) begin
      n_copy_read++;
      f.parent.n_cread++;
      mc_release_check(f.parent);
    end
    last_progress = vif.cyc;
    sched.frame_done(port);
  endfunction
endclass : ita_bmqm_sb
