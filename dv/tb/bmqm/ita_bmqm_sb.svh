// ita_bmqm_sb: the model and scoreboard of the BM/QM testbench (specification, chapters
// "Buffer manager" and "Queue manager").
//
// Admission: every o_res_credit pulse is one admission, in frame order, either an enqueue
// (o_enq) or a BM drop event (o_evt_drop_core while o_evt_drop_ped_busy); the expected
// outcome follows the admission's precedence: error mark (truncation, MAC error), ACT_DROP
// with its reason, buffer exhausted (as the test predicts, or either way where frees race),
// no free descriptor (QM's free count in the join cycle less the enqueue of that cycle),
// else enqueue with the descriptor's fields. Drop events carry the reason and the counted
// length; queue drops and interrupt pulses go with exactly the drops that have them.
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
  int exp_pd_free;
  bit prev_deq_nb = 0;
  enq_req_t prev_enq;
  int prev_pd_free;
  longint last_adm = -1;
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
    cells_ub    = 0;
    exp_pd_free = npds;
    prev_deq_nb = 0;
    prev_enq    = '0;
    prev_pd_free = npds;
    last_adm    = -1;
  endfunction

  function int qid_of(int unsigned port, int unsigned qu);
    return (port << qw) | (qu & (nq - 1));
  endfunction

  function int qid_desc(ita_bmqm_frame f);
    return qid_of(f.desc.dst_port, f.desc.dst_queue);
  endfunction

  function bit idle();
    if (adm_q.size() != 0 || dq.size() != 0) return 0;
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

  // A TBL_BM_STATUS read for the flow control.
  function void status_polled(ita_bmqm_ta_item it);
    ita_bm_pkg::bm_ta_status_t s;
    s = ita_bm_pkg::bm_ta_status_t'(it.rdata);
    if (it.err) error("TBL_BM_STATUS read answered with err");
    if ((s.free_bank0 > ncells_cfg / 2) || (s.free_bank1 > ncells_cfg / 2) || !s.init_done) begin
      error($sformatf("TBL_BM_STATUS free %0d/%0d init %0d", s.free_bank0, s.free_bank1, s.init_done
            ));
    end
    // Nothing waits for the walker: the cells of every frame dropped before the access are
    // back in the free lists.
    if (s.walk_pending == 0) begin
      while (walk.size() > 0 && walk[0].t <= it.t_req) begin
        cells_ub -= walk[0].n;
        void'(walk.pop_front());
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
  // Admission
  // ----------------------------------------------------------------------------------------
  function void sample_adm();
    enq_req_t      e;
    bit            busy;
    ita_bmqm_frame f;
    drop_reason_e  exp;
    drop_reason_e  obs;
    bit            may_exh;
    bit            qexp;
    e    = vif.enq;
    busy = vif.drop_ped_busy;
    if (!vif.res_credit) begin
      if (e.vld) error("o_enq without o_res_credit");
      if (busy) error("BM drop event without o_res_credit");
      if (vif.evt_qdrop.vld) error("o_evt_qdrop without an admission");
      if (vif.irq_exhausted || vif.irq_no_pd) error("interrupt pulse without an admission");
      return;
    end
    if (e.vld == busy) begin
      error($sformatf("admission with o_enq.vld %0d and BM drop event %0d", e.vld, busy));
      return;
    end
    if (adm_q.size() == 0) begin
      error("admission without a frame placed");
      return;
    end
    f = adm_q.pop_front();
    f.t_adm = vif.cyc;
    last_progress = vif.cyc;
    if (f.t_desc < 0 || f.t_desc >= vif.cyc)
      error($sformatf("%s admitted before its descriptor", f.str()));
    if (f.t_last < 0 || f.t_last >= vif.cyc)
      error($sformatf("%s admitted before its last word", f.str()));
    exp     = f.static_drop();
    may_exh = 0;
    if (exp == DROP_NONE) begin
      if (f.exh == ita_bmqm_frame::EXH_MUST) exp = DROP_BUF_EXHAUSTED;
      else if (f.exh == ita_bmqm_frame::EXH_MAY) may_exh = 1;
    end
    // QM's free count in the join cycle, less the enqueue issued in that cycle.
    if ((exp == DROP_NONE) && (prev_pd_free - int'(prev_enq.vld) <= 0)) exp = DROP_NO_DESCRIPTOR;
    obs = e.vld ? DROP_NONE : drop_reason_e'(vif.evt_drop_core.idx);
    if (may_exh && (obs == DROP_BUF_EXHAUSTED)) exp = DROP_BUF_EXHAUSTED;
    if (obs != exp) begin
      error($sformatf("%s: admitted as %s, expected %s", f.str(), obs.name(), exp.name()));
    end
    f.drop = obs;
    if (!e.vld) begin
      // Drop event, queue drop, interrupts.
      if (!vif.evt_drop_core.vld || (vif.evt_drop_core.bytes != len_t'(f.len))) begin
        error($sformatf(
              "%s: drop event vld %0d bytes %0d",
              f.str(),
              vif.evt_drop_core.vld,
              vif.evt_drop_core.bytes
              ));
      end
      qexp = ((obs == DROP_BUF_EXHAUSTED) || (obs == DROP_NO_DESCRIPTOR)) &&
          (f.desc.action == ACT_FORWARD) && !f.err;
      if (vif.evt_qdrop.vld != qexp) begin
        error($sformatf("%s (%s): o_evt_qdrop.vld %0d", f.str(), obs.name(), vif.evt_qdrop.vld));
      end else if (qexp && ((int'(vif.evt_qdrop.idx) != qid_desc(
              f
          )) || (vif.evt_qdrop.bytes != len_t'(f.len)))) begin
        error($sformatf(
              "%s: queue drop idx %0d bytes %0d", f.str(), vif.evt_qdrop.idx, vif.evt_qdrop.bytes));
      end
      if (qexp) n_qdrop++;
      if (vif.irq_exhausted != (obs == DROP_BUF_EXHAUSTED) ||
          vif.irq_no_pd != (obs == DROP_NO_DESCRIPTOR)) begin
        error($sformatf(
              "%s (%s): interrupt pulses exhausted %0d no-descriptor %0d",
              f.str(),
              obs.name(),
              vif.irq_exhausted,
              vif.irq_no_pd
              ));
      end
      n_drop[int'(obs)]++;
      if (f.err && f.ncells() > 1) n_err_multi++;
      // Exhaustion in the middle of the frame: cells were free before it, fewer than it
      // needs, and none was left while its record waited for the descriptor.
      if ((f.free_before > 0) && (int'(f.ncells()) > f.free_before) && f.free0_seen) begin
        n_exh_mid++;
        n_exh_mid_by[int'(obs)]++;
      end
      walk.push_back('{t: vif.cyc, n: f.ncells()});
    end else begin
      check_enq(f, e);
    end
    last_adm = vif.cyc;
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
    // Descriptor to enqueue, where the frame was written well before its descriptor and
    // every earlier frame was admitted before it.
    if ((f.t_desc >= f.t_last + 64) && (last_adm < f.t_desc)) begin
      d2e_n++;
      if (f.t_adm - f.t_desc < d2e_min) d2e_min = f.t_adm - f.t_desc;
      if (f.t_adm - f.t_desc > d2e_max) d2e_max = f.t_adm - f.t_desc;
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
    if ((r.port != d.f.desc.dst_port) || (r.queue != d.f.desc.dst_queue) || (r.pkt != exp)) begin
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
    disp.push(d.f, d.f.desc.dst_port);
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
    last_progress = vif.cyc;
    sched.frame_done(port);
  endfunction
endclass : ita_bmqm_sb
