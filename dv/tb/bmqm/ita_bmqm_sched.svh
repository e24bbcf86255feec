// ita_bmqm_sched: the scheduler's side of QM: dequeue requests, at most one per cycle, only
// for a queue that holds a packet not yet requested. It keeps its own count per queue from
// the enqueues it observes (an enqueue counts in its own cycle, so a queue may be dequeued in
// the cycle its packet is enqueued) and limits the frames at the dispatcher per port.
// Modes: random dequeues; a dequeue in the cycle of an enqueue to that queue (random, or
// forced for one queue); back-to-back dequeues of one queue; locks per queue; stop.
class ita_bmqm_sched;
  virtual ita_tb_bmqm_if vif;
  ita_bmqm_sb sb;
  int unsigned tq;  // queues
  int unsigned nq;  // queues per port
  int unsigned qw;  // log2(nq)
  // Knobs
  int unsigned deq_pct = 50;  // chance of a dequeue in a cycle
  int unsigned same_pct = 20;  // chance of a dequeue of the queue enqueued now
  int unsigned slots = 2;  // frames per port at the dispatcher
  bit stop = 0;  // no dequeues except forced ones
  int force_q = -1;  // dequeue this queue in the cycle of its enqueue
  int burst_q = -1;  // dequeue this queue in every cycle it has a packet
  bit lock[];  // no random dequeue of this queue
  // State
  int avail[];  // packets enqueued and not yet requested
  int inflight[];  // frames per port dequeued and not completely read
  // Statistics: dequeues in the cycle of an enqueue to the same queue, by packets held before
  int unsigned same_case[4];
  int unsigned n_forced = 0;
  int unsigned n_deq = 0;
  int unsigned n_b2b = 0;  // dequeues of the queue dequeued in the previous cycle
  // This cycle
  bit deq_vld;
  int deq_q;
  bit deq_bypass;
  local int last_q = -1;

  function new(virtual ita_tb_bmqm_if vif, int unsigned nports, int unsigned nq);
    this.vif = vif;
    this.nq  = nq;
    this.qw  = $clog2(nq);
    this.tq  = (nports + 1) * nq;
    lock     = new[tq];
    avail    = new[tq];
    inflight = new[nports + 1];
    flush();
    foreach (same_case[i]) same_case[i] = 0;
  endfunction

  function void flush();
    foreach (avail[i]) avail[i] = 0;
    foreach (inflight[i]) inflight[i] = 0;
    foreach (lock[i]) lock[i] = 0;
    force_q = -1;
    burst_q = -1;
    last_q  = -1;
  endfunction

  function int unsigned port_of(int q);
    return q >> qw;
  endfunction

  local function bit can(int q, bit ignore_lock);
    return (avail[q] > 0) && (ignore_lock || !lock[q]) && (inflight[port_of(q)] < int'(slots));
  endfunction

  // One cycle. e_vld/e_q: the enqueue of this cycle.
  bit deq_hold_prev = 0;
  int unsigned n_deq_hold = 0;  // dequeue holds honoured
  function void step(bit e_vld, int e_q);
    bit hold_skip;
    int n_before;
    int pick;
    int cand[$];
    n_before = 0;
    if (e_vld) begin
      n_before = avail[e_q];
      avail[e_q]++;
    end
    deq_vld = 0;
    deq_q   = -1;
    pick    = -1;
    // QM's dequeue hold (chapter "Queue manager", Dequeue hold): no dequeue request in the
    // cycle after o_deq_hold.
    hold_skip = deq_hold_prev;
    deq_hold_prev = vif.rst_n && (vif.deq_hold === 1'b1);
    if (hold_skip) n_deq_hold++;
    if (vif.rst_n && !hold_skip) begin
      if (e_vld && (force_q == e_q) && (avail[e_q] > 0)) begin
        pick = e_q;
        n_forced++;
      end else if ((burst_q >= 0) && can(burst_q, 1)) begin
        pick = burst_q;
      end else if (!stop && e_vld && can(e_q, 0) && ($urandom_range(0, 99) < same_pct)) begin
        pick = e_q;
      end else if (!stop && ($urandom_range(0, 99) < deq_pct)) begin
        for (int q = 0; q < int'(tq); q++) if (can(q, 0)) cand.push_back(q);
        if (cand.size() > 0) pick = cand[$urandom_range(0, cand.size()-1)];
      end
    end
    if (pick >= 0) begin
      deq_vld    = 1;
      deq_q      = pick;
      deq_bypass = e_vld && (e_q == pick) && (n_before == 0);
      if (e_vld && (e_q == pick)) same_case[(n_before>3)?3 : n_before]++;
      if (pick == last_q) n_b2b++;
      avail[pick]--;
      inflight[port_of(pick)]++;
      n_deq++;
      sb.deq_issued(pick, e_vld && (e_q == pick), n_before);
    end
    last_q = pick;
    vif.deq.vld   <= deq_vld;
    vif.deq.port  <= port_t'((pick >= 0) ? port_of(pick) : $urandom);
    vif.deq.queue <= queue_t'((pick >= 0) ? (pick & (nq - 1)) : $urandom);
  endfunction

  function void frame_done(int unsigned port);
    inflight[port]--;
  endfunction
endclass : ita_bmqm_sched
