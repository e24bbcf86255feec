// ita_scoreboard: checks every frame that leaves the switch against the reference model, per
// egress port and queue, in order, and accounts for every drop by its reason.
//
// add() takes the model's prediction for each offered frame. A frame predicted to leave is
// kept in the order list of (egress port, queue, ingress port): frames from one ingress port
// to one egress queue leave in arrival order (the specification, "Ordering"). egress() finds a
// received frame by its tag and checks port, bytes, abort flag and order; predicted frames
// ahead of it in its order list are lost frames: allowed only when the prediction says a drop
// the model cannot time may take them (may_lose), and each is reconciled with the switch's
// drop counters at the end. A lost frame that arrives later is an order error.
// finish() ends the run: every frame still pending is lost (the same rule), and the model
// counters are built from the final fates for check_counters().
//
// Deferred decisions (table writes under traffic): a prediction marked deferred waits
// (ST_UNDECIDED) until decide() gives it the decision for the table as the frame's lookups
// saw it; it then joins its order list at the place of its frame id. A frame that leaves
// before it is decided is an error.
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

  ita_mdl_switch   mdl;
  ita_mdl_expect   by_tag[int unsigned];
  ita_mdl_expect   order_q[int unsigned]                                [$];
  ita_mdl_expect   all                                              [$];
  int unsigned     errors;
  int unsigned     max_errors_shown;
  longint unsigned received;
  longint unsigned lost;
  longint unsigned predicted_drops;
  longint unsigned drop_by_reason[int unsigned];
  // Frames whose fate was confirmed (received, or dropped as predicted), by the resolver's
  // precedence row, and frames received at the CPU port by their trap reason (finish())
  longint unsigned row_count[int unsigned];
  longint unsigned trap_by_reason[int unsigned];
  longint unsigned rx_by_port[int unsigned];
  longint unsigned tx_by_port[int unsigned];
  longint unsigned rx_by_queue[int unsigned];
  // Received frames' latency, first ingress beat to first egress beat (core cycles)
  longint unsigned lat_min;
  longint unsigned lat_max;
  // Hook for coverage of queue events and drops
  ita_coverage     cov;
  // While set (resets asserted), aborted, cut or unknown frames are counted, not errors.
  bit              tolerant;
  longint unsigned tolerated;
  // Deferred decisions, by tag; how many were decided and how many changed by it
  ita_mdl_expect   undecided[int unsigned];
  longint unsigned deferred_total;
  longint unsigned deferred_changed;
  // Single-domain resets: aborted frames tolerated while abort_ok; touched frames
  bit              abort_ok;
  bit              show_lost;  // +show_lost: print every lost frame
  longint unsigned touched_total;
  longint unsigned lost_touched;
  longint unsigned withdrawn;

  function new(ita_mdl_switch m);
    mdl              = m;
    errors           = 0;
    max_errors_shown = 20;
    received         = 0;
    lost             = 0;
    predicted_drops  = 0;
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
  endfunction

  // Starts a new phase after a reset: frames still pending are lost (allowed where the
  // prediction says may_lose), and the accounting of the counters starts again (the init
  // sweep cleared them). Predictions stay known, so an old frame that leaves later is an error.
  function void new_epoch();
    foreach (order_q[k]) begin
      while (order_q[k].size() > 0) begin
        ita_mdl_expect y;
        y = order_q[k].pop_front();
        y.state = ita_mdl_expect::ST_LOST;
        if (!y.may_lose) error($sformatf("%s lost in a reset", y.brief()));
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
    lost            = 0;
    predicted_drops = 0;
    drop_by_reason.delete();
    row_count.delete();
    trap_by_reason.delete();
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= max_errors_shown) $error("scoreboard: %s", msg);
  endfunction

  static function int unsigned okey(int unsigned port, int unsigned q, int unsigned src);
    return (port * 8 + q) * 16 + src;
  endfunction

  function void add(ita_mdl_expect x);
    if (by_tag.exists(x.frm.id)) begin
      error($sformatf("two frames with tag %0d", x.frm.id));
      return;
    end
    by_tag[x.frm.id] = x;
    all.push_back(x);
    if (x.deferred) begin
      x.state = ita_mdl_expect::ST_UNDECIDED;
      undecided[x.frm.id] = x;
      return;
    end
    place(x);
  endfunction

  // A decided prediction joins its order list at the place of its frame id (frames of one
  // ingress port are offered in id order), or is counted as a predicted drop.
  local function void place(ita_mdl_expect x);
    int unsigned k;
    int i;
    if (!x.delivered()) begin
      x.state = ita_mdl_expect::ST_DROPPED;
      predicted_drops++;
      return;
    end
    x.state = ita_mdl_expect::ST_PENDING;
    k = okey(x.dst_port, x.dst_queue, x.frm.src_port);
    i = order_q[k].size();
    while (i > 0 && order_q[k][i-1].frm.id > x.frm.id) i--;
    order_q[k].insert(i, x);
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
    if (core) x.core_touched = 1'b1;
  endfunction

  // The test takes back a frame it queued and never drove (its driver was flushed).
  function void withdraw(ita_mdl_expect x);
    int unsigned k;
    if (x.state == ita_mdl_expect::ST_UNDECIDED) undecided.delete(x.frm.id);
    if (x.state == ita_mdl_expect::ST_PENDING) begin
      k = okey(x.dst_port, x.dst_queue, x.frm.src_port);
      foreach (order_q[k][i]) begin
        if (order_q[k][i] == x) begin
          order_q[k].delete(i);
          break;
        end
      end
    end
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
        if (order_q[k][i].core_touched) begin
          order_q[k][i].state = ita_mdl_expect::ST_LOST;
          lost_touched++;
          order_q[k].delete(i);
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

  function void egress(ita_frame got);
    int unsigned t;
    ita_mdl_expect x;
    int unsigned k;
    string why;
    t = got.tag();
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
    if (x.state == ita_mdl_expect::ST_RECEIVED) begin
      error($sformatf("port %0d: %s received twice", got.dst_port, x.brief()));
      return;
    end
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
    if (x.state == ita_mdl_expect::ST_LOST && x.core_touched) begin
      error($sformatf(
            "port %0d: %s left after the recovery from a core reset", got.dst_port, x.brief()));
      return;
    end
    if (x.state == ita_mdl_expect::ST_LOST) begin
      error($sformatf(
            "port %0d: %s out of order (a later frame of its queue left first)",
            got.dst_port,
            x.brief()
            ));
      x.state = ita_mdl_expect::ST_RECEIVED;
      if (x.touched) lost_touched--;
      else lost--;
      return;
    end
    if (got.dst_port != x.dst_port) begin
      error($sformatf("%s left on port %0d", x.brief(), got.dst_port));
      return;
    end
    why = x.compare(got);
    if (why != "" && tolerant) begin
      tolerated++;
      return;
    end
    if (why != "")
      error($sformatf(
            "port %0d: %s: %s\ngot:\n%s\nexpected:\n%s",
            got.dst_port,
            x.brief(),
            why,
            got.hex(),
            hex_q(
                x.exp_data
            )
            ));
    k = okey(x.dst_port, x.dst_queue, x.frm.src_port);
    while (order_q[k].size() > 0 && order_q[k][0] != x) begin
      ita_mdl_expect y;
      y = order_q[k].pop_front();
      mark_lost(y, $sformatf("before %s", x.frm.brief()));
    end
    if (order_q[k].size() > 0) void'(order_q[k].pop_front());
    x.state = ita_mdl_expect::ST_RECEIVED;
    received++;
    if (got.t_first >= x.frm.t_first) begin
      longint unsigned l;
      l = got.t_first - x.frm.t_first;
      if (l < lat_min) lat_min = l;
      if (l > lat_max) lat_max = l;
    end
    if (cov != null) cov.sample_queue(x, 1'b1);
  endfunction

  local function void mark_lost(ita_mdl_expect y, string where);
    if (show_lost) $display("scoreboard: lost (%s): %s", where, y.brief());
    y.state = ita_mdl_expect::ST_LOST;
    if (y.touched) begin
      lost_touched++;
      return;
    end
    lost++;
    if (!y.may_lose) error($sformatf("%s lost (%s)", y.brief(), where));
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

  // Frames predicted to leave and not seen yet.
  function longint unsigned pending();
    longint unsigned n;
    n = undecided.size();
    foreach (order_q[k]) n += order_q[k].size();
    return n;
  endfunction

  // Ends the run and builds the model's counters from the frames' final fates.
  function void finish();
    foreach (order_q[k]) begin
      while (order_q[k].size() > 0) mark_lost(order_q[k].pop_front(), "never left");
    end
    foreach (undecided[t]) mark_lost(undecided[t], "its lookups were never seen");
    undecided.delete();
    mdl.cnt.clear();
    row_count.delete();
    trap_by_reason.delete();
    foreach (all[i]) begin
      mdl.account(all[i]);
      if (all[i].state inside {ita_mdl_expect::ST_RECEIVED, ita_mdl_expect::ST_DROPPED} &&
          all[i].parsed) begin
        if (!row_count.exists(all[i].rsv_row)) row_count[all[i].rsv_row] = 0;
        row_count[all[i].rsv_row]++;
      end
      if (all[i].state == ita_mdl_expect::ST_RECEIVED && all[i].dst_port == mdl.cfg.cpu_port) begin
        if (!trap_by_reason.exists(all[i].desc.trap_reason))
          trap_by_reason[all[i].desc.trap_reason] = 0;
        trap_by_reason[all[i].desc.trap_reason]++;
      end
      if (all[i].state == ita_mdl_expect::ST_DROPPED) begin
        if (!drop_by_reason.exists(all[i].reason)) drop_by_reason[all[i].reason] = 0;
        drop_by_reason[all[i].reason]++;
        if (cov != null) cov.sample_drop(all[i]);
      end
    end
  endfunction

  // Compares the counters read back from the switch with the model's. dut is indexed as the
  // model's counters. Deterministic reasons: the switch's count equals the model's, less the
  // frames an untimed drop took first; untimed reasons: their sum equals the frames lost plus
  // those taken. Returns the number of mismatches.
  function int unsigned check_counters(ita_mdl_counters dut, bit strict);
    int unsigned bad;
    longint unsigned taken;
    longint unsigned untimed_sum;
    longint unsigned rx_deficit;
    bad = 0;
    taken = 0;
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
      if (dut.drop[r].pkts > mdl.cnt.drop[r].pkts ||
          (strict && dut.drop[r].pkts != mdl.cnt.drop[r].pkts) ||
          (dut.drop[r].pkts == mdl.cnt.drop[r].pkts && dut.drop[r].bytes != mdl.cnt.drop[r].bytes))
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
      if (dut.drop[r].pkts <= mdl.cnt.drop[r].pkts)
        taken += mdl.cnt.drop[r].pkts - dut.drop[r].pkts;
    end
    if (untimed_sum != lost + taken || (strict && untimed_sum != 0)) begin
      bad++;
      error($sformatf(
            "untimed drops counted %0d, frames lost %0d, predicted drops taken by them %0d",
            untimed_sum,
            lost,
            taken
            ));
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
    // Queue counters: every lost frame is lost before its enqueue.
    for (int unsigned q = 0; q < mdl.cfg.total_queues(); q++) begin
      if (dut.enq[q].pkts != mdl.cnt.enq[q].pkts || dut.enq[q].bytes != mdl.cnt.enq[q].bytes ||
          dut.deq[q].pkts != mdl.cnt.deq[q].pkts || dut.deq[q].bytes != mdl.cnt.deq[q].bytes) begin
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
    // Queue drops: the drops of forwarded frames charged to their destination queue
    // (admission, buffer exhausted, no descriptor).
    begin
      longint unsigned qd;
      longint unsigned qr;
      qd = 0;
      for (int unsigned q = 0; q < mdl.cfg.total_queues(); q++) qd += dut.qdrop[q].pkts;
      qr = dut.drop[ita_pkg::DROP_ADMISSION].pkts + dut.drop[ita_pkg::DROP_BUF_EXHAUSTED].pkts +
          dut.drop[ita_pkg::DROP_NO_DESCRIPTOR].pkts;
      if (qd != qr) begin
        bad++;
        error($sformatf("queue drop counters sum to %0d, queue-charged drops %0d", qd, qr));
      end
    end
    return bad;
  endfunction

  function string summary();
    string s;
    s = $sformatf(
        "%0d predicted, %0d received, %0d predicted drops, %0d lost, %0d tolerated, %0d errors",
        all.size(),
        received,
        predicted_drops,
        lost,
        tolerated,
        errors
    );
    if (deferred_total != 0)
      s = {s, $sformatf("; %0d deferred decisions, %0d changed", deferred_total, deferred_changed)};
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
