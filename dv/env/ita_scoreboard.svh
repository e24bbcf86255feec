// ita_scoreboard: checks every copy that leaves the switch against the reference model, per
// egress port and queue, in order, byte for byte, and accounts for every drop by its reason.
//
// add() takes the model's prediction for each offered frame: a drop with its reason, or the
// list of its copies (ita_mdl_copy). Each copy predicted to leave is kept in the order list of
// (egress port, queue, ingress port): frames from one ingress port to one egress queue leave
// in arrival order, unicast frames and the multicast replicator's copies alike (buffer
// manager chapter, "Order"), so the two share one list. egress() finds a received
// frame by its tag and the queue it left from by its dequeue: watch_deq() notes the queue of
// every dequeue (the queue manager's dequeue response, through the probe) by egress port and
// the descriptor's ingress timestamp, which names the frame (the packer starts at most one
// frame per core cycle). A frame that leaves a MAC port finds its timestamp by its tag (the
// core monitor's ts_of, from the frame's start word at the parser input); a frame that leaves
// the CPU port, in its trap header. Copies of one frame to one port leave in the order of
// their dequeues, so the n-th copy of a frame to leave a port is the one of its n-th dequeue
// there. The frame is taken for its pending copy in that queue (of several there, the first
// in its order list whose bytes match) and bytes, abort flag and order are checked; it is an
// error if the frame has no pending copy in that queue, and, outside resets (which clear the
// notes), if no dequeue of it was noted.
// Copies ahead of the one taken in its order list are lost copies: allowed only when the
// prediction says a drop the model cannot time may take them (may_lose), and each is
// reconciled with the switch's drop counters at the end. A lost copy that arrives later is an
// order error. finish() ends the run: every copy still pending is lost (the same rule), and
// the model counters are built from the final fates for check_counters().
//
// Either-way predictions (ita_mdl_expect::alt): the copies of both predictions are optional;
// a received frame matches a copy of either; at the end the received copies must be exactly
// those of one prediction (less copies that may be lost), which is then the frame's fate.
//
// Deferred decisions (table writes under traffic): a prediction marked deferred waits
// (ST_UNDECIDED) until decide() gives it the decision for the table as the frame's lookups
// saw it; its copies then join their order lists at the place of the frame id. A frame that
// leaves before it is decided is an error.
// Resets of single domains: touch() marks a frame that a reset may take: it may be lost
// (counted apart, not reconciled with the drop counters), and if it leaves it must leave as
// predicted. A frame taken by a core reset (core_touched) that leaves after recovery() is an
// error. While abort_ok is set (a core reset cuts the frames on the egress streams), aborted
// frames are counted as tolerated. withdraw() takes back a frame the test never drove.
class ita_scoreboard;
  // Drop reasons that the model cannot time; the switch's counts of them must equal the
  // frames lost (plus predicted drops that such a drop took first).
  static function bit untimed(ita_pkg::drop_reason_e r);
    return r inside {ita_pkg::DROP_ING_OVERFLOW, ita_pkg::DROP_ADMISSION,
                     ita_pkg::DROP_BUF_EXHAUSTED, ita_pkg::DROP_NO_DESCRIPTOR};
  endfunction

  ita_mdl_switch mdl;
  ita_mdl_expect by_tag[int unsigned];
  ita_mdl_copy order_q[int unsigned][$];
  ita_mdl_expect all[$];
  int unsigned errors;
  int unsigned max_errors_shown;
  longint unsigned received;  // copies received and matched
  longint unsigned frames_received;  // frames with at least one copy received
  longint unsigned lost;  // frames taken whole (no copy left) by a drop the model cannot time
  longint unsigned lost_copies;  // copies lost from frames of which other copies left
  longint unsigned lost_uc;  // of the frames lost whole: not replicated
  longint unsigned lost_rep;  // ... replicated, with their copy counts
  int unsigned lost_rep_n[$];
  longint unsigned predicted_drops;
  longint unsigned copy_drops;  // copies dropped as predicted for their own reason
  longint unsigned drop_by_reason[int unsigned];
  // Frames whose fate was confirmed (received, or dropped as predicted), by the resolver's
  // precedence row, and copies received at the CPU port by their trap reason (finish())
  longint unsigned row_count[int unsigned];
  longint unsigned trap_by_reason[int unsigned];
  longint unsigned copies_by_kind[int unsigned];
  // Either-way predictions: how many, and how many the switch decided for the alternative
  longint unsigned either_total;
  longint unsigned either_alt;
  // Received frames' latency, first ingress beat to first egress beat (core cycles)
  longint unsigned lat_min;
  longint unsigned lat_max;
  // Hook for coverage of queue events and drops
  ita_coverage cov;
  // While set (resets asserted), aborted, cut or unknown frames are counted, not errors.
  bit tolerant;
  longint unsigned tolerated;
  // Deferred decisions, by tag; how many were decided and how many changed by it
  ita_mdl_expect undecided[int unsigned];
  longint unsigned deferred_total;
  longint unsigned deferred_changed;
  // Single-domain resets: aborted frames tolerated while abort_ok; touched frames
  bit abort_ok;
  bit show_lost;  // +show_lost: print every lost copy
  longint unsigned touched_total;
  longint unsigned lost_touched;
  longint unsigned withdrawn;
  // Egress frames matched per tag (either-way decisions)
  int unsigned got_n[int unsigned];
  // Frames seen per egress port, in arrival order (every frame, matched or not)
  longint unsigned rx_count[int unsigned];
  // Queues of the dequeues, in dequeue order, by egress port and ingress timestamp
  int unsigned deq_q[bit [39:0]][$];
  longint unsigned deq_n;  // frames received whose queue was taken from their dequeue
  // The core monitor (ingress timestamps of the frames at the parser input, by tag)
  ita_core_monitor cmon;
  // Queue watermarks and latency histograms from the queue manager's enqueues and dequeues
  // (watch_obs(); a test that checks them starts it)
  ita_mdl_obs obs;

  function new(ita_mdl_switch m);
    mdl              = m;
    obs              = new(m.cfg);
    errors           = 0;
    max_errors_shown = 20;
    received         = 0;
    frames_received  = 0;
    lost             = 0;
    lost_copies      = 0;
    lost_uc          = 0;
    lost_rep         = 0;
    predicted_drops  = 0;
    copy_drops       = 0;
    either_total     = 0;
    either_alt       = 0;
    lat_min          = '1;
    lat_max          = 0;
    cov              = null;
    tolerant         = 1'b0;
    tolerated        = 0;
    deferred_total   = 0;
    deferred_changed = 0;
    abort_ok         = 1'b0;
    show_lost        = $test$plusargs("show_lost");
    touched_total    = 0;
    lost_touched     = 0;
    withdrawn        = 0;
    deq_n            = 0;
    cmon             = null;
  endfunction

  // Steps the watermark and histogram model (ita_mdl_obs) once per core cycle with the queue
  // manager's enqueue, dequeue request and dequeue response and the table-access request of
  // that cycle; a core reset returns it to its reset state. Its own errors count here.
  task watch_obs(virtual ita_core_probe_if vif, virtual ita_clk_rst_if crif);
    int unsigned e0;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        if (obs.started) obs.reset();
        continue;
      end
      e0 = obs.errors;
      obs.step(crif.core_cycle, vif.enq, vif.deq_req, vif.deq, vif.ta_req);
      errors += obs.errors - e0;
    end
  endtask

  // Notes the queue of every dequeue (the queue manager's dequeue response), keyed by the
  // egress port and the descriptor's ingress timestamp: a port's frames leave in the order of
  // its dequeues (a frame of a port with transmit disabled is dequeued and not sent; its note
  // is never taken).
  task watch_deq(virtual ita_core_probe_if vif);
    forever begin
      @(posedge vif.clk);
      // A core reset restarts the timestamps and ends every frame in flight.
      if (!vif.rst_n) deq_q.delete();
      else if (vif.deq.vld)
        deq_q[{8'(vif.deq.port), 32'(vif.deq.pkt.ts_in)}].push_back(vif.deq.queue);
    end
  endtask

  // The queue a received frame left from, from its dequeue; -1 when none was noted. On the CPU
  // port the trap header carries the ingress timestamp (bytes 8 to 11); on a MAC port it is
  // the one of the frame's start word at the parser input (by its tag).
  local function int deq_queue(ita_frame got);
    bit [39:0] key;
    bit [31:0] ts;
    if (got.dst_port == mdl.cfg.cpu_port) begin
      if (got.data.size() < ita_pkg::TRAP_HDR_B) return -1;
      ts = {got.data[8], got.data[9], got.data[10], got.data[11]};
    end else begin
      if (cmon == null || !cmon.ts_of.exists(got.tag())) return -1;
      ts = cmon.ts_of[got.tag()];
    end
    key = {8'(got.dst_port), ts};
    if (!deq_q.exists(key) || deq_q[key].size() == 0) return -1;
    return int'(deq_q[key].pop_front());
  endfunction

  // Starts a new phase after a reset: copies still pending are lost (allowed where the
  // prediction says may_lose), and the accounting of the counters starts again (the init
  // sweep cleared them). Predictions stay known, so an old frame that leaves later is an error.
  function void new_epoch();
    foreach (order_q[k]) begin
      while (order_q[k].size() > 0) begin
        ita_mdl_copy y;
        y = order_q[k].pop_front();
        y.state = ita_mdl_copy::CS_LOST;
        if (!y.may_lose && !y.optional) error($sformatf("%s lost in a reset", y.parent.brief()));
        y.parent.update_state();
      end
    end
    foreach (undecided[t]) begin
      undecided[t].state = ita_mdl_expect::ST_LOST;
      if (!undecided[t].may_lose) error($sformatf("%s undecided at a reset", undecided[t].brief()));
    end
    undecided.delete();
    foreach (all[i])
    if (all[i].state == ita_mdl_expect::ST_PENDING) all[i].state = ita_mdl_expect::ST_LOST;
    all.delete();
    received        = 0;
    frames_received = 0;
    lost            = 0;
    lost_copies     = 0;
    lost_uc         = 0;
    lost_rep        = 0;
    predicted_drops = 0;
    copy_drops      = 0;
    drop_by_reason.delete();
    row_count.delete();
    trap_by_reason.delete();
    copies_by_kind.delete();
    deq_q.delete();
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= max_errors_shown) $error("scoreboard: %s", msg);
  endfunction

  // Order list of a copy: egress port, queue, ingress port, and whether the replicator made it.
  static function int unsigned okey(ita_mdl_copy c);
    return ((c.port * 8 + c.queue) * 16) + c.parent.frm.src_port;
  endfunction

  function void add(ita_mdl_expect x);
    if (by_tag.exists(x.frm.id)) begin
      error($sformatf("two frames with tag %0d", x.frm.id));
      return;
    end
    by_tag[x.frm.id] = x;
    all.push_back(x);
    if (x.alt != null) either_total++;
    if (x.deferred) begin
      x.state = ita_mdl_expect::ST_UNDECIDED;
      undecided[x.frm.id] = x;
      return;
    end
    place(x);
  endfunction

  local function void place_copies(ita_mdl_expect x);
    foreach (x.copies[j]) begin
      ita_mdl_copy c;
      int unsigned k;
      int i;
      c = x.copies[j];
      if (!c.delivered()) begin
        c.state = ita_mdl_copy::CS_DROPPED;
        continue;
      end
      c.state = ita_mdl_copy::CS_PENDING;
      k = okey(c);
      i = order_q[k].size();
      while (i > 0 && order_q[k][i-1].parent.frm.id > x.frm.id) i--;
      order_q[k].insert(i, c);
    end
  endfunction

  // A decided prediction's copies join their order lists at the place of the frame id
  // (frames of one ingress port are offered in id order), or it is counted as a predicted drop.
  local function void place(ita_mdl_expect x);
    if (!x.delivered()) begin
      x.state = ita_mdl_expect::ST_DROPPED;
      predicted_drops++;
      return;
    end
    x.state = ita_mdl_expect::ST_PENDING;
    place_copies(x);
    if (x.alt != null) begin
      foreach (x.copies[i]) x.copies[i].optional = 1'b1;
      foreach (x.alt.copies[i]) begin
        x.alt.copies[i].optional = 1'b1;
        x.alt.copies[i].alt_id   = 1;
        x.alt.copies[i].parent   = x;
      end
      place_copies(x.alt);
    end
    x.update_state();
  endfunction

  // Gives a deferred prediction x the decision y made for the table its lookups saw.
  function void decide(ita_mdl_expect x, ita_mdl_expect y);
    if (x.state != ita_mdl_expect::ST_UNDECIDED) return;
    undecided.delete(x.frm.id);
    x.take(y);
    deferred_total++;
    if (x.changed) deferred_changed++;
    place(x);
  endfunction

  // A reset may have taken x (see the header). core: a core reset.
  function void touch(ita_mdl_expect x, bit core);
    if (!x.touched) touched_total++;
    x.touched  = 1'b1;
    x.may_lose = 1'b1;
    foreach (x.copies[i]) x.copies[i].may_lose = 1'b1;
    if (core) x.core_touched = 1'b1;
  endfunction

  local function void unlist(ita_mdl_copy c);
    int unsigned k;
    k = okey(c);
    if (!order_q.exists(k)) return;
    foreach (order_q[k][i]) begin
      if (order_q[k][i] == c) begin
        order_q[k].delete(i);
        return;
      end
    end
  endfunction

  // The test takes back a frame it queued and never drove (its driver was flushed).
  function void withdraw(ita_mdl_expect x);
    if (x.state == ita_mdl_expect::ST_UNDECIDED) undecided.delete(x.frm.id);
    foreach (x.copies[i]) if (x.copies[i].state == ita_mdl_copy::CS_PENDING) unlist(x.copies[i]);
    if (x.alt != null)
      foreach (x.alt.copies[i])
      if (x.alt.copies[i].state == ita_mdl_copy::CS_PENDING) unlist(x.alt.copies[i]);
    if (x.state == ita_mdl_expect::ST_DROPPED) predicted_drops--;
    x.state = ita_mdl_expect::ST_WITHDRAWN;
    withdrawn++;
    foreach (all[i]) begin
      if (all[i] == x) begin
        all.delete(i);
        break;
      end
    end
  endfunction

  // After the recovery from a core reset: every frame the reset took that has not left is
  // lost; if it leaves later, that is an error.
  function void recovery();
    foreach (order_q[k]) begin
      for (int i = order_q[k].size() - 1; i >= 0; i--) begin
        if (order_q[k][i].parent.core_touched) begin
          ita_mdl_expect x;
          x = order_q[k][i].parent;
          order_q[k][i].state = ita_mdl_copy::CS_LOST;
          order_q[k].delete(i);
          x.update_state();
          if (x.state == ita_mdl_expect::ST_LOST) lost_touched++;
        end
      end
    end
    begin
      int unsigned tags[$];
      foreach (undecided[t]) if (undecided[t].core_touched) tags.push_back(t);
      foreach (tags[i]) begin
        undecided[tags[i]].state = ita_mdl_expect::ST_LOST;
        lost_touched++;
        undecided.delete(tags[i]);
      end
    end
  endfunction

  // Copies of x (and of its alternative) to port p in state st.
  local function void copies_at(ita_mdl_expect x, int unsigned p, ita_mdl_copy::cstate_e st,
                                ref ita_mdl_copy r[$]);
    foreach (x.copies[i])
    if (x.copies[i].port == p && x.copies[i].state == st) r.push_back(x.copies[i]);
    if (x.alt != null)
      foreach (x.alt.copies[i])
      if (x.alt.copies[i].port == p && x.alt.copies[i].state == st) r.push_back(x.alt.copies[i]);
  endfunction

  function void egress(ita_frame got);
    int unsigned t;
    ita_mdl_expect x;
    ita_mdl_copy cand[$];
    ita_mdl_copy c;
    int unsigned k;
    string why;
    longint unsigned seq;
    int hq;
    if (!rx_count.exists(got.dst_port)) rx_count[got.dst_port] = 0;
    seq = rx_count[got.dst_port]++;
    t   = got.tag();
    if ((tolerant || abort_ok) && got.aborted) begin
      tolerated++;
      return;
    end
    if (tolerant && !by_tag.exists(t)) begin
      tolerated++;
      return;
    end
    if (!by_tag.exists(t)) begin
      error($sformatf(
            "port %0d: frame of %0d bytes with unknown tag %08x:\n%s",
            got.dst_port,
            got.data.size(),
            t,
            got.hex()
            ));
      return;
    end
    x = by_tag[t];
    if (got.aborted) error($sformatf("port %0d: %s left aborted", got.dst_port, x.brief()));
    if (x.state == ita_mdl_expect::ST_DROPPED) begin
      error($sformatf(
            "port %0d: %s left the switch (expected drop %s)",
            got.dst_port,
            x.frm.brief(),
            x.reason.name()
            ));
      return;
    end
    if (x.state == ita_mdl_expect::ST_UNDECIDED) begin
      error($sformatf(
            "port %0d: %s left before its lookups were seen at the resolver",
            got.dst_port,
            x.frm.brief()
            ));
      return;
    end
    if (x.state == ita_mdl_expect::ST_WITHDRAWN) begin
      error($sformatf("port %0d: %s left, but it was never driven", got.dst_port, x.frm.brief()));
      return;
    end
    copies_at(x, got.dst_port, ita_mdl_copy::CS_PENDING, cand);
    if (cand.size() == 0) begin
      ita_mdl_copy late[$];
      ita_mdl_copy done[$];
      copies_at(x, got.dst_port, ita_mdl_copy::CS_LOST, late);
      copies_at(x, got.dst_port, ita_mdl_copy::CS_RECEIVED, done);
      if (late.size() > 0 && x.core_touched) begin
        error($sformatf(
              "port %0d: %s left after the recovery from a core reset", got.dst_port, x.brief()));
      end else if (late.size() > 0 && late[0].optional) begin
        error($sformatf(
              "port %0d: %s: an either-way copy left after a later frame of its queue",
              got.dst_port,
              x.brief()
              ));
      end else if (late.size() > 0) begin
        error($sformatf(
              "port %0d: %s out of order (a later frame of its queue left first)",
              got.dst_port,
              x.brief()
              ));
        late[0].state = ita_mdl_copy::CS_RECEIVED;
        if (x.touched) lost_touched--;
        else if (x.state == ita_mdl_expect::ST_LOST) lost--;
        else lost_copies--;
        x.update_state();
      end else if (done.size() > 0) begin
        error($sformatf("port %0d: %s received twice", got.dst_port, x.brief()));
      end else begin
        error($sformatf("%s left on port %0d", x.brief(), got.dst_port));
      end
      return;
    end
    // The queue the frame left from, from its dequeue. Outside resets (which clear the notes)
    // every received frame finds its dequeue.
    hq = deq_queue(got);
    if (hq >= 0) deq_n++;
    if (hq < 0 && !tolerant && !abort_ok && !x.touched)
      error($sformatf(
            "port %0d: %s: no dequeue to the port noted with its ingress timestamp",
            got.dst_port,
            x.brief()
            ));
    // Of the pending copies for the port in that queue (copies of one frame in one queue are
    // listed in the frame's copy order), the first whose bytes match, else the first (its
    // difference reported); without a noted dequeue (resets only), the first whose bytes match.
    c   = cand[0];
    why = c.compare(got);
    begin
      bit found;
      bit in_q;
      found = 1'b0;
      in_q  = 1'b0;
      foreach (cand[i]) begin
        if (found) break;
        if (hq >= 0 && int'(cand[i].queue) != hq) continue;
        if (!in_q) begin
          c    = cand[i];
          why  = c.compare(got);
          in_q = 1'b1;
        end
        if (cand[i].compare(got) != "") continue;
        c     = cand[i];
        why   = "";
        found = 1'b1;
      end
      if (!in_q) why = $sformatf("left from queue %0d, predicted in queue %0d", hq, c.queue);
    end
    if (why != "" && tolerant) begin
      tolerated++;
      return;
    end
    if (why != "")
      error($sformatf(
            "port %0d: %s: %s: %s\ngot:\n%s\nexpected:\n%s",
            got.dst_port,
            x.brief(),
            c.brief(),
            why,
            got.hex(),
            hex_q(
                c.exp_data
            )
            ));
    k = okey(c);
    while (order_q[k].size() > 0 && order_q[k][0] != c)
    mark_lost(order_q[k].pop_front(), $sformatf("before %s", x.frm.brief()));
    if (order_q[k].size() > 0) void'(order_q[k].pop_front());
    c.state   = ita_mdl_copy::CS_RECEIVED;
    c.rx_seq  = seq;
    c.t_first = got.t_first;
    // Either-way: the same output may be a copy of both predictions.
    if (c.optional) begin
      foreach (cand[i]) begin
        if (cand[i].alt_id != c.alt_id && cand[i].state == ita_mdl_copy::CS_PENDING &&
            cand[i].compare(
                got
            ) == "") begin
          unlist(cand[i]);
          cand[i].state = ita_mdl_copy::CS_RECEIVED;
          break;
        end
      end
    end
    if (!got_n.exists(t)) begin
      got_n[t] = 0;
      frames_received++;
    end
    got_n[t]++;
    received++;
    x.update_state();
    if (got.t_first >= x.frm.t_first) begin
      longint unsigned l;
      l = got.t_first - x.frm.t_first;
      if (l < lat_min) lat_min = l;
      if (l > lat_max) lat_max = l;
    end
    if (cov != null) cov.sample_queue(c, 1'b1);
  endfunction

  local function void mark_lost(ita_mdl_copy y, string where);
    ita_mdl_expect x;
    x = y.parent;
    if (show_lost) $display("scoreboard: lost (%s): %s: %s", where, x.brief(), y.brief());
    y.state = ita_mdl_copy::CS_LOST;
    x.update_state();
    if (y.optional) return;
    if (x.touched) begin
      if (x.state == ita_mdl_expect::ST_LOST) lost_touched++;
      return;
    end
    if (!y.may_lose) error($sformatf("%s: %s lost (%s)", x.brief(), y.brief(), where));
  endfunction

  static function string hex_q(const ref byte unsigned d[$]);
    string s;
    s = "";
    foreach (d[i]) begin
      if (i >= 64) break;
      s = {s, $sformatf("%02x", d[i]), ((i % 16) == 15) ? "\n" : " "};
    end
    return s;
  endfunction

  // Copies predicted to leave and not seen yet (either-way copies not counted).
  function longint unsigned pending();
    longint unsigned n;
    n = undecided.size();
    foreach (order_q[k]) foreach (order_q[k][i]) if (!order_q[k][i].optional) n++;
    return n;
  endfunction

  // The fate of an either-way frame: the prediction whose copies are exactly those received
  // (less copies that may be lost).
  local function void choose(ita_mdl_expect x);
    int unsigned n;
    n = got_n.exists(x.frm.id) ? got_n[x.frm.id] : 0;
    for (int k = 0; k < 2; k++) begin
      ita_mdl_expect y;
      bit ok;
      int unsigned r;
      y  = (k == 0) ? x : x.alt;
      ok = 1'b1;
      r  = 0;
      foreach (y.copies[i]) begin
        if (y.copies[i].state == ita_mdl_copy::CS_RECEIVED) r++;
        else if (y.copies[i].state != ita_mdl_copy::CS_DROPPED && !y.copies[i].may_lose) ok = 1'b0;
      end
      if (ok && r == n) begin
        x.chosen = k;
        if (k == 1) either_alt++;
        foreach (y.copies[i]) y.copies[i].optional = 1'b0;
        return;
      end
    end
    x.chosen = 0;
    error($sformatf("either-way %s: the %0d copies received match neither prediction", x.brief(), n
          ));
  endfunction

  // Ends the run and builds the model's counters from the final fates.
  function void finish();
    foreach (order_q[k]) begin
      while (order_q[k].size() > 0) mark_lost(order_q[k].pop_front(), "never left");
    end
    // A frame whose lookups were never seen never entered the pipeline (an ingress overflow
    // took it): its copies were never placed, so they are marked lost here, else the loop
    // below would find them pending and not count the frame among the frames lost whole.
    foreach (undecided[t]) begin
      undecided[t].state = ita_mdl_expect::ST_LOST;
      foreach (undecided[t].copies[i]) undecided[t].copies[i].state = ita_mdl_copy::CS_LOST;
      if (!undecided[t].may_lose)
        error($sformatf("%s: its lookups were never seen", undecided[t].brief()));
      else lost++;
    end
    undecided.delete();
    mdl.cnt.clear();
    row_count.delete();
    trap_by_reason.delete();
    copies_by_kind.delete();
    lost        = 0;
    lost_copies = 0;
    lost_uc     = 0;
    lost_rep    = 0;
    lost_rep_n.delete();
    copy_drops = 0;
    foreach (all[i]) begin
      ita_mdl_expect x;
      ita_mdl_expect y;
      x = all[i];
      if (x.alt != null && x.state != ita_mdl_expect::ST_DROPPED) choose(x);
      y = (x.chosen == 1) ? x.alt : x;
      x.update_state();
      if (x.state == ita_mdl_expect::ST_LOST && !x.touched) begin
        lost++;
        if (y.replicated) begin
          lost_rep++;
          lost_rep_n.push_back(y.copies.size());
        end else lost_uc++;
      end
      if (x.state == ita_mdl_expect::ST_RECEIVED || x.state == ita_mdl_expect::ST_DROPPED) begin
        foreach (y.copies[j]) begin
          ita_mdl_copy c;
          c = y.copies[j];
          if (c.state == ita_mdl_copy::CS_LOST && !x.touched) lost_copies++;
          if (c.state == ita_mdl_copy::CS_DROPPED) copy_drops++;
          if (c.state == ita_mdl_copy::CS_RECEIVED) begin
            if (!copies_by_kind.exists(c.kind)) copies_by_kind[c.kind] = 0;
            copies_by_kind[c.kind]++;
          end
          if (c.state == ita_mdl_copy::CS_RECEIVED && c.port == mdl.cfg.cpu_port) begin
            int unsigned r;
            // The copy's own trap reason (its trap header's byte 0): a list entry's or a
            // mirror copy's is TRAP_NONE even when the frame also has a copy to the CPU.
            r = c.trap_reason;
            if (!trap_by_reason.exists(r)) trap_by_reason[r] = 0;
            trap_by_reason[r]++;
          end
        end
      end
      mdl.account(x);
      if (x.parsed && x.state inside {ita_mdl_expect::ST_RECEIVED, ita_mdl_expect::ST_DROPPED})
      begin
        if (!row_count.exists(x.rsv_row)) row_count[x.rsv_row] = 0;
        row_count[x.rsv_row]++;
      end
      if (x.state == ita_mdl_expect::ST_DROPPED && !x.delivered()) begin
        if (!drop_by_reason.exists(x.reason)) drop_by_reason[x.reason] = 0;
        drop_by_reason[x.reason]++;
        if (cov != null) cov.sample_drop(x);
      end
    end
  endfunction

  // Compares the counters read back from the switch with the model's. dut is indexed as the
  // model's counters. Deterministic reasons: the switch's count equals the model's, less the
  // frames an untimed drop took first; untimed reasons: their sum equals the frames lost plus
  // those taken. Returns the number of mismatches.
  function int unsigned check_counters(ita_mdl_counters dut, bit strict, bit mc = 1'b0);
    int unsigned bad;
    longint unsigned taken;
    longint unsigned taken_txd;  // copies predicted dropped at the dispatcher, taken earlier
    longint unsigned untimed_sum;
    longint unsigned rx_deficit;
    longint unsigned plus;
    bad = 0;
    taken = 0;
    taken_txd = 0;
    untimed_sum = 0;
    for (int unsigned r = 0; r < ita_pkg::NUM_DROP_REASONS; r++) begin
      ita_pkg::drop_reason_e re;
      re = ita_pkg::drop_reason_e'(r);
      if (untimed(re)) begin
        untimed_sum += dut.drop[r].pkts;
        if (dut.drop[r].pkts != 0)
          $display(
              "scoreboard: untimed drop %s counted by the switch: %0d frames",
              re.name(),
              dut.drop[r].pkts
          );
        if (mdl.cnt.drop[r].pkts != 0) begin
          bad++;
          error($sformatf(
                "model counts %0d drops of the untimed reason %s", mdl.cnt.drop[r].pkts, re.name()
                ));
        end
        continue;
      end
      // Transmit disabled: up to txd_plus more, the copies of replicated frames lost whole that
      // reached the dispatcher (their bytes then not compared)
      plus = (re == ita_pkg::DROP_TX_DISABLED) ? mdl.cnt.txd_plus.pkts : 0;
      if (dut.drop[r].pkts > mdl.cnt.drop[r].pkts + plus ||
          (strict && dut.drop[r].pkts != mdl.cnt.drop[r].pkts) ||
          (plus == 0 && dut.drop[r].pkts == mdl.cnt.drop[r].pkts &&
           dut.drop[r].bytes != mdl.cnt.drop[r].bytes))
      begin
        bad++;
        error($sformatf(
              "drop counter %s: switch %0d frames %0d bytes, model %0d frames %0d bytes",
              re.name(),
              dut.drop[r].pkts,
              dut.drop[r].bytes,
              mdl.cnt.drop[r].pkts,
              mdl.cnt.drop[r].bytes
              ));
      end
      if (dut.drop[r].pkts <= mdl.cnt.drop[r].pkts) begin
        if (re == ita_pkg::DROP_TX_DISABLED) taken_txd += mdl.cnt.drop[r].pkts - dut.drop[r].pkts;
        else taken += mdl.cnt.drop[r].pkts - dut.drop[r].pkts;
      end
    end
    // Frames lost whole: a unicast frame by one untimed drop of the drop-reason table; a
    // replicated frame either before the replicator (one drop there) or by the admission of
    // each of its copies (its n copies in the replicator's table, mc). Copies lost from frames
    // of which other copies left: the replicator's table.
    begin
      longint unsigned a;
      a = (untimed_sum >= lost_uc + taken) ? untimed_sum - lost_uc - taken : 0;
      if (untimed_sum < lost_uc + taken || a > lost_rep + taken_txd ||
          (strict && untimed_sum != 0)) begin
        bad++;
        error($sformatf(
              "untimed drops counted %0d; %s %0d, replicated frames lost %0d, %s %0d",
              untimed_sum,
              "unicast frames lost",
              lost_uc,
              lost_rep,
              "predicted drops taken by them",
              taken
              ));
      end
      if (mc) bad += check_mc(dut, (a > lost_rep) ? lost_rep : a, strict, taken_txd);
    end
    // Receive counters: an ingress overflow takes a frame before it is counted as received.
    rx_deficit = 0;
    for (int unsigned p = 0; p <= mdl.cfg.nports; p++) begin
      if (dut.rx[p].pkts > mdl.cnt.rx[p].pkts ||
          (dut.rx[p].pkts == mdl.cnt.rx[p].pkts && dut.rx[p].bytes != mdl.cnt.rx[p].bytes)) begin
        bad++;
        error($sformatf(
              "rx counter port %0d: switch %0d frames %0d bytes, model %0d frames %0d bytes",
              p,
              dut.rx[p].pkts,
              dut.rx[p].bytes,
              mdl.cnt.rx[p].pkts,
              mdl.cnt.rx[p].bytes
              ));
      end
      if (dut.rx[p].pkts <= mdl.cnt.rx[p].pkts) rx_deficit += mdl.cnt.rx[p].pkts - dut.rx[p].pkts;
      if (dut.tx[p].pkts != mdl.cnt.tx[p].pkts || dut.tx[p].bytes != mdl.cnt.tx[p].bytes) begin
        bad++;
        error($sformatf(
              "tx counter port %0d: switch %0d frames %0d bytes, model %0d frames %0d bytes",
              p,
              dut.tx[p].pkts,
              dut.tx[p].bytes,
              mdl.cnt.tx[p].pkts,
              mdl.cnt.tx[p].bytes
              ));
      end
    end
    if (rx_deficit != dut.drop[ita_pkg::DROP_ING_OVERFLOW].pkts) begin
      bad++;
      for (int unsigned p = 0; p <= mdl.cfg.nports; p++)
      $display(
          "scoreboard: rx port %0d: switch %0d frames %0d bytes, model %0d frames %0d bytes",
          p,
          dut.rx[p].pkts,
          dut.rx[p].bytes,
          mdl.cnt.rx[p].pkts,
          mdl.cnt.rx[p].bytes
      );
      error($sformatf(
            "rx counters %0d frames below the model, ingress overflow drops %0d",
            rx_deficit,
            dut.drop[ita_pkg::DROP_ING_OVERFLOW].pkts
            ));
    end
    // Queue counters: every lost frame is lost before its enqueue; a copy predicted dropped at
    // the dispatcher may have been taken before its enqueue in a lossy run (enq_opt), and one
    // of a replicated frame lost whole may have been enqueued (enq_plus).
    for (int unsigned q = 0; q < mdl.cfg.total_queues(); q++) begin
      ita_mdl_counters::cnt_t o;
      ita_mdl_counters::cnt_t u;
      o = mdl.cnt.enq_opt[q];
      u = mdl.cnt.enq_plus[q];
      if (dut.enq[q].pkts > mdl.cnt.enq[q].pkts + u.pkts ||
          dut.enq[q].pkts + o.pkts < mdl.cnt.enq[q].pkts ||
          dut.deq[q].pkts != dut.enq[q].pkts || dut.deq[q].bytes != dut.enq[q].bytes ||
          (o.pkts == 0 && u.pkts == 0 && (dut.enq[q].bytes != mdl.cnt.enq[q].bytes ||
                                          dut.enq[q].pkts != mdl.cnt.enq[q].pkts))) begin
        bad++;
        error($sformatf(
              "queue %0d: switch enq %0d/%0d deq %0d/%0d, model enq %0d/%0d deq %0d/%0d",
              q,
              dut.enq[q].pkts,
              dut.enq[q].bytes,
              dut.deq[q].pkts,
              dut.deq[q].bytes,
              mdl.cnt.enq[q].pkts,
              mdl.cnt.enq[q].bytes,
              mdl.cnt.deq[q].pkts,
              mdl.cnt.deq[q].bytes
              ));
      end
    end
    // Queue drops: the drops of unicast frames charged to their destination queue
    // (admission, buffer exhausted, no descriptor).
    begin
      longint unsigned qd;
      longint unsigned qr;
      qd = 0;
      for (int unsigned q = 0; q < mdl.cfg.total_queues(); q++) qd += dut.qdrop[q].pkts;
      qr = dut.drop[ita_pkg::DROP_ADMISSION].pkts + dut.drop[ita_pkg::DROP_BUF_EXHAUSTED].pkts +
          dut.drop[ita_pkg::DROP_NO_DESCRIPTOR].pkts;
      // An exhausted replicated frame has no single queue and is not charged to one (the
      // buffer manager chapter): at most lost_rep of the drops are not in a queue counter.
      if (qd > qr || qd + lost_rep < qr) begin
        bad++;
        error($sformatf(
              "queue drop counters sum to %0d, queue-charged drops %0d, %s %0d",
              qd,
              qr,
              "replicated frames lost whole",
              lost_rep
              ));
      end
    end
    return bad;
  endfunction

  // The replicator's counters (with mc reads): copies enqueued per queue equal the model's; the
  // copy drops of untimed reasons (admission, no descriptor) are the copies lost plus the
  // copies of the replicated frames lost whole that a frames did not take before the
  // replicator (a of them, from the drop-reason table); their per-queue counts sum to them;
  // DROP_EMPTY_GROUP (no copy requested) equals the model's.
  local function int unsigned check_mc(ita_mdl_counters dut, longint unsigned a, bit strict,
                                       longint unsigned taken_txd);
    int unsigned bad;
    longint unsigned m;
    longint unsigned qd;
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned all_n;
    int unsigned sorted[$];
    bad = 0;
    // Copies enqueued per queue: the model's, plus up to enq_plus (copies predicted dropped at
    // the dispatcher of replicated frames lost whole, their bytes then not compared).
    for (int unsigned q = 0; q < mdl.cfg.total_queues(); q++) begin
      longint unsigned u;
      u = mdl.cnt.enq_plus[q].pkts;
      if (dut.mc_copy[q].pkts < mdl.cnt.mc_copy[q].pkts ||
          dut.mc_copy[q].pkts > mdl.cnt.mc_copy[q].pkts + u ||
          (u == 0 && dut.mc_copy[q].bytes != mdl.cnt.mc_copy[q].bytes)) begin
        bad++;
        error($sformatf(
              "replicator copies of queue %0d: switch %0d/%0d, model %0d/%0d",
              q,
              dut.mc_copy[q].pkts,
              dut.mc_copy[q].bytes,
              mdl.cnt.mc_copy[q].pkts,
              mdl.cnt.mc_copy[q].bytes
              ));
      end
    end
    for (int unsigned r = 0; r < ita_pkg::NUM_DROP_REASONS; r++) begin
      if (untimed(ita_pkg::drop_reason_e'(r))) continue;
      if (dut.mc_drop[r].pkts != mdl.cnt.mc_drop[r].pkts ||
          dut.mc_drop[r].bytes != mdl.cnt.mc_drop[r].bytes) begin
        bad++;
        error($sformatf(
              "replicator drops of reason %0d: switch %0d/%0d, model %0d/%0d",
              r,
              dut.mc_drop[r].pkts,
              dut.mc_drop[r].bytes,
              mdl.cnt.mc_drop[r].pkts,
              mdl.cnt.mc_drop[r].bytes
              ));
      end
    end
    m  = dut.mc_drop[ita_pkg::DROP_ADMISSION].pkts + dut.mc_drop[ita_pkg::DROP_NO_DESCRIPTOR].pkts;
    qd = 0;
    for (int unsigned q = 0; q < mdl.cfg.total_queues(); q++) qd += dut.mc_qdrop[q].pkts;
    if (qd != m) begin
      bad++;
      error($sformatf("replicator queue drops sum to %0d, copy drops by untimed reasons %0d", qd, m
            ));
    end
    sorted = lost_rep_n;
    sorted.sort();
    all_n = 0;
    foreach (sorted[i]) all_n += sorted[i];
    lo = all_n;
    hi = all_n;
    for (int unsigned i = 0; i < a && i < sorted.size(); i++) begin
      lo -= sorted[sorted.size()-1-i];
      hi -= sorted[i];
    end
    // A copy predicted dropped at the dispatcher of a replicated frame lost whole may have been
    // enqueued (not dropped at admission): up to txd_plus fewer copy drops.
    lo = (lo > mdl.cnt.txd_plus.pkts) ? lo - mdl.cnt.txd_plus.pkts : 0;
    if (m < lost_copies + lo || m > lost_copies + hi + taken_txd || (strict && m != 0)) begin
      bad++;
      error($sformatf(
            "replicator copy drops %0d: copies lost %0d, %s %0d to %0d",
            m,
            lost_copies,
            "copies of the replicated frames lost whole",
            lo,
            hi
            ));
    end
    return bad;
  endfunction

  // The frames and copies lost, by queue and by source port, against the counters that have
  // a queue or a port (after finish() and check_counters(), dut as read there; mc: the
  // replicator's tables were read). A unicast frame lost whole to queue q was dropped at the
  // buffer manager, charged to q (qdrop: admission, buffer exhausted, no descriptor), or taken
  // by an ingress overflow before the parser (no queue). An exhausted replicated frame of a
  // forward action is charged to its unicast destination's queue too; one of a group action to
  // no queue; a replicated frame that reached the replicator loses each copy to that copy's
  // queue (mc_qdrop). So per queue q, with U lost unicast frames, R lost replicated frames with
  // their unicast copy in q, C copies in q of replicated frames lost whole and L copies in q lost
  // from replicated frames of which other copies left:
  //   qdrop[q] <= U + R, and the U - qdrop[q] in excess sum to at most the ingress overflows;
  //   L <= mc_qdrop[q] <= L + C (with mc);
  // per source port, the receive counter is below the model's by at most the frames lost
  // whole from that port. Copies predicted dropped at the dispatcher that an untimed drop took
  // first (transmit disabled) widen every upper bound by their number. Prints each queue and
  // port with losses. Returns the number of mismatches.
  function int unsigned check_losses(ita_mdl_counters dut, bit mc);
    int unsigned bad;
    longint unsigned u_q[int unsigned];
    longint unsigned r_q[int unsigned];
    longint unsigned c_q[int unsigned];
    longint unsigned l_q[int unsigned];
    longint unsigned lost_src[int unsigned];
    longint unsigned excess;
    longint unsigned ov;
    longint unsigned txd;
    bad = 0;
    for (int unsigned q = 0; q < mdl.cfg.total_queues(); q++) begin
      u_q[q] = 0;
      r_q[q] = 0;
      c_q[q] = 0;
      l_q[q] = 0;
    end
    for (int unsigned p = 0; p <= mdl.cfg.nports; p++) lost_src[p] = 0;
    foreach (all[i]) begin
      ita_mdl_expect x;
      ita_mdl_expect y;
      x = all[i];
      if (x.touched) continue;
      y = (x.chosen == 1) ? x.alt : x;
      if (x.state == ita_mdl_expect::ST_LOST) begin
        lost_src[x.frm.src_port]++;
        foreach (y.copies[j]) begin
          ita_mdl_copy c;
          c = y.copies[j];
          if (c.state != ita_mdl_copy::CS_LOST) continue;
          if (!y.replicated) u_q[c.qid]++;
          else begin
            c_q[c.qid]++;
            if (c.kind == ita_mdl_copy::CK_UNICAST) r_q[c.qid]++;
          end
        end
      end else if (x.state inside {ita_mdl_expect::ST_RECEIVED, ita_mdl_expect::ST_DROPPED}) begin
        foreach (y.copies[j])
        if (y.copies[j].state == ita_mdl_copy::CS_LOST && y.replicated) l_q[y.copies[j].qid]++;
      end
    end
    ov  = dut.drop[ita_pkg::DROP_ING_OVERFLOW].pkts;
    txd = 0;
    if (mdl.cnt.drop[ita_pkg::DROP_TX_DISABLED].pkts > dut.drop[ita_pkg::DROP_TX_DISABLED].pkts)
      txd = mdl.cnt.drop[ita_pkg::DROP_TX_DISABLED].pkts - dut.drop[ita_pkg::DROP_TX_DISABLED].pkts;
    excess = 0;
    for (int unsigned q = 0; q < mdl.cfg.total_queues(); q++) begin
      longint unsigned qd;
      longint unsigned mq;
      qd = dut.qdrop[q].pkts;
      mq = mc ? dut.mc_qdrop[q].pkts : 0;
      if (u_q[q] > qd) excess += u_q[q] - qd;
      if (qd != 0 || mq != 0 || u_q[q] != 0 || c_q[q] != 0 || l_q[q] != 0)
        $display(
            "scoreboard: queue %0d (port %0d queue %0d): %0d %s %0d %s %0d %s %0d, %s %0d",
            q,
            q / mdl.cfg.nqueues,
            q % mdl.cfg.nqueues,
            u_q[q],
            "unicast frames lost, queue drops counted",
            qd,
            "; copies lost from frames lost whole",
            c_q[q],
            "and from frames received",
            l_q[q],
            "replicator queue drops counted",
            mq
        );
      if (qd > u_q[q] + r_q[q] + txd) begin
        bad++;
        error($sformatf(
              "queue %0d: %0d queue drops counted, %0d unicast and %0d replicated frames lost",
              q,
              qd,
              u_q[q],
              r_q[q]
              ));
      end
      if (mc && (mq < l_q[q] || mq > l_q[q] + c_q[q] + txd)) begin
        bad++;
        error($sformatf(
              "queue %0d: %0d replicator queue drops counted, %0d copies lost, %0d %s",
              q,
              mq,
              l_q[q],
              c_q[q],
              "copies of replicated frames lost whole"
              ));
      end
    end
    if (excess > ov) begin
      bad++;
      error($sformatf(
            "%0d unicast frames lost beyond their queues' drop counts, %0d ingress overflows",
            excess,
            ov
            ));
    end
    for (int unsigned p = 0; p <= mdl.cfg.nports; p++) begin
      longint unsigned d;
      d = (mdl.cnt.rx[p].pkts > dut.rx[p].pkts) ? mdl.cnt.rx[p].pkts - dut.rx[p].pkts : 0;
      if (d != 0 || lost_src[p] != 0)
        $display(
            "scoreboard: source port %0d: %0d frames lost whole, %0d not counted received",
            p,
            lost_src[p],
            d
        );
      if (d > lost_src[p]) begin
        bad++;
        error($sformatf(
              "source port %0d: receive counter %0d below the model, %0d frames lost",
              p,
              d,
              lost_src[p]
              ));
      end
    end
    return bad;
  endfunction

  function string summary();
    string s;
    s = $sformatf(
        "%0d predicted, %0d copies received (%0d frames), %0d predicted drops",
        all.size(),
        received,
        frames_received,
        predicted_drops
    );
    s = {
      s,
      $sformatf(
          ", %0d copies dropped as predicted, %0d either-way (%0d the alternative)",
          copy_drops,
          either_total,
          either_alt
      )
    };
    s = {
      s,
      $sformatf(
          ", %0d lost, %0d copies lost, %0d tolerated, %0d errors",
          lost,
          lost_copies,
          tolerated,
          errors
      )
    };
    if (deferred_total != 0)
      s = {s, $sformatf("; %0d deferred decisions, %0d changed", deferred_total, deferred_changed)};
    s = {s, $sformatf("; %0d frames taken by the queue of their dequeue", deq_n)};
    if (touched_total != 0 || withdrawn != 0)
      s = {
        s,
        $sformatf(
            "; %0d touched by resets, %0d of them lost, %0d withdrawn",
            touched_total,
            lost_touched,
            withdrawn
        )
      };
    return s;
  endfunction
endclass : ita_scoreboard
