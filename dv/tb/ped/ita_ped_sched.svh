// ita_ped_sched: the queue manager and scheduler as the dispatcher sees them: dequeue
// responses, at most one per cycle, for a port only while it holds a dequeue credit (one per
// descriptor slot, ita_pkg::PED_DESC_SLOTS per port) and is not paused (o_pause). Each
// o_credit_ret pulse returns one credit; it marks the read context's load of the port's
// oldest descriptor not yet loaded, one cycle before the pulse (specification, dispatcher
// chapter: "context load to o_credit_ret 1"), where the transmit enable is sampled. Checks: no
// credit returned that was not taken, none on a port without a descriptor waiting, and the
// load in the response cycle of a descriptor that reaches an idle context with an empty FIFO
// (idle: the port's last frame's final read at least IDLE_AFTER cycles back, which covers the
// wait for its plan and its bubbles, chapter "final read of a frame to the first read of the
// port's next frame": 1 to 5 plus one cycle per bubble, each bubble granted within all_ports
// cycles; a frame with bubbles also its o_evt_tx seen, since a bubble waits for an egress FIFO
// credit). No response before o_init_done (the next-hop sweep after a core reset). At the
// response the frame's expected edit is taken from the table-access model's copy of its next
// hop.
class ita_ped_sched;
  virtual ita_tb_ped_if vif;
  ita_ped_bm bm;
  ita_ped_sb sb;
  ita_ped_ta ta;
  localparam int unsigned IDLE_AFTER = 5 + 2 * NP + 2;
  // Knobs
  int unsigned rsp_pct = 60;  // chance of a response in a cycle with a port to serve
  bit respect_pause = 1;
  // State
  ita_ped_frame pend[NP][$];  // frames of each port waiting for their dequeue
  ita_ped_frame loadq[NP][$];  // dequeued, not yet loaded by the read context
  ita_ped_frame last_f[NP];  // the port's last frame loaded
  int credits[NP];
  // Statistics
  int unsigned errors = 0;
  int unsigned n_rsp = 0;
  int unsigned n_idle_load = 0;  // loads in the response cycle checked
  int unsigned n_pause_hold = 0;  // cycles a port with frames was held by pause

  function new(virtual ita_tb_ped_if vif);
    this.vif = vif;
    flush();
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: scheduler model: %s", vif.cyc, msg);
  endfunction

  function void flush();
    foreach (pend[p]) pend[p].delete();
    foreach (loadq[p]) loadq[p].delete();
    foreach (last_f[p]) last_f[p] = null;
    foreach (credits[p]) credits[p] = PED_DESC_SLOTS;
  endfunction

  function bit idle();
    foreach (pend[p]) if (pend[p].size() != 0 || loadq[p].size() != 0) return 0;
    return 1;
  endfunction

  function int unsigned pending();
    int unsigned n;
    n = 0;
    foreach (pend[p]) n += pend[p].size();
    return n;
  endfunction

  // Credit pulses of this cycle.
  function void sample_credit();
    ita_ped_frame f;
    for (int p = 0; p <= MAX_PORTS; p++) begin
      if (!vif.credit_ret[p]) continue;
      if (p >= int'(NP)) begin
        error($sformatf("o_credit_ret[%0d] beyond the ports", p));
        continue;
      end
      if (loadq[p].size() == 0) begin
        error($sformatf("credit returned on port %0d with no descriptor waiting", p));
        continue;
      end
      credits[p]++;
      if (credits[p] > int'(PED_DESC_SLOTS)) begin
        error($sformatf("port %0d: more credits returned than taken", p));
        credits[p] = PED_DESC_SLOTS;
      end
      f = loadq[p].pop_front();
      f.t_load = vif.cyc - 1;
      f.loaded = 1;
      if (f.idle_at_rsp) begin
        n_idle_load++;
        if (f.t_load != f.t_rsp) begin
          error($sformatf(
                "%s reached an idle context in cycle %0d, loaded in %0d", f.str(), f.t_rsp, f.t_load
                ));
        end
      end
      last_f[p] = f;
      sb.loaded(f);
    end
  endfunction

  // The dequeue response of this cycle.
  function void step();
    int           cand[$];
    int           p;
    ita_ped_frame f;
    deq_rsp_t     r;
    r = deq_rsp_t'($bits(deq_rsp_t)'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                                      $urandom, $urandom, $urandom}));
    r.vld = 1'b0;
    for (int q = 0; q < int'(NP); q++) begin
      if (pend[q].size() == 0 || credits[q] == 0) continue;
      if (respect_pause && vif.pause[q]) begin
        n_pause_hold++;
        continue;
      end
      cand.push_back(q);
    end
    if (vif.init_done && (ta.preload_q.size() == 0) && cand.size() > 0 && $urandom_range(
            0, 99
        ) < rsp_pct) begin
      p = cand[$urandom_range(0, cand.size()-1)];
      f = pend[p].pop_front();
      credits[p]--;
      f.t_rsp = vif.cyc;
      f.resolve(ta.tbl[int'(f.pkt.rw.nhop)], vif.router_mac);
      // Idle context, empty FIFO: every earlier frame loaded and the last one's final read
      // issued IDLE_AFTER cycles back (its plan and bubbles are done).
      f.idle_at_rsp = (loadq[p].size() == 0) &&
          ((last_f[p] == null) ||
           ((last_f[p].t_rd_last >= 0) && (last_f[p].t_rd_last + IDLE_AFTER <= vif.cyc) &&
            ((last_f[p].slot_bubbles() == 0) || (last_f[p].t_evt >= 0))));
      loadq[p].push_back(f);
      bm.walks[p].push_back(f);
      sb.responded(f);
      r.vld   = 1'b1;
      r.port  = port_t'(p);
      r.queue = queue_t'(f.queue);
      r.pkt   = f.pkt;
      n_rsp++;
    end
    vif.deq_rsp <= r;
  endfunction
endclass : ita_ped_sched
