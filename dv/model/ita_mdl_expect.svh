// ita_mdl_expect: the reference model's prediction for one offered frame: its parse, its
// descriptor, where it is counted, and either the one reason it is dropped with (counted once)
// or the list of its copies (ita_mdl_copy), each with egress port, queue and the exact bytes
// it must leave with. The scoreboard keeps it and marks what happened to it and its copies.
//
// Either-way predictions: where the timing of hardware learning leaves open whether a frame's
// lookups saw a learned entry (the exact-match chapter gives the learn engine's work no fixed
// cycle), the model predicts both outcomes: alt holds the other prediction, and the copies of
// both are optional. The scoreboard accepts the frame when its received copies are exactly the
// copies of one of the two predictions (less copies that may be lost), and counts which.
class ita_mdl_expect;
  typedef enum int unsigned {
    DCLS_NONE = 0,  // not dropped
    DCLS_ING  = 1,  // dropped by the aggregator (drop_ing events)
    DCLS_CORE = 2,  // dropped in the pipeline (drop_core events, from BM or PED)
    DCLS_MC   = 3   // no copy of a replicated frame requested (mc_drop, DROP_EMPTY_GROUP)
  } drop_class_e;
  typedef enum int unsigned {
    ST_PENDING   = 0,  // copies expected at egress, some not seen yet
    ST_RECEIVED  = 1,  // every copy resolved, at least one received
    ST_LOST      = 2,  // taken whole by a drop the model cannot time (no copy received)
    ST_DROPPED   = 3,  // dropped as predicted, never expected at egress
    ST_UNDECIDED = 4,  // the decision waits for the cycle of the frame's lookups (deferred)
    ST_WITHDRAWN = 5   // taken back by the test before it was driven
  } state_e;

  ita_frame frm;
  ita_pkg::parse_result_t pr;
  ita_pkg::pkt_desc_t desc;
  int unsigned rsv_row;  // precedence row of the resolver (ita_mdl_resolver::row_e), 0 if none
  bit parsed;  // the frame reached the parser
  ita_pkg::drop_reason_e reason;  // reason the frame is counted with, DROP_NONE when forwarded
  drop_class_e drop_class;
  bit rx_counted;  // counted as received by the aggregator
  int unsigned rx_len;  // length the aggregator passes on (truncated)
  // Bytes of an aggregator drop (drop class DCLS_ING): the bytes received, for an injected
  // frame those after its inject header
  int unsigned ing_bytes;
  ita_mdl_copy copies[$];  // outputs of a forwarded frame (empty when dropped)
  bit replicated;  // handed to the multicast replicator (group, mirror or copy to the CPU)
  bit may_lose;  // a drop the model cannot time may take the frame whole
  state_e state;
  // Either-way prediction (see the header): the alternative, and which one the switch chose
  // (-1 while undecided, 0 this prediction, 1 the alternative).
  ita_mdl_expect alt;
  int chosen;
  // A key of the frame's lookups is written while traffic runs: the prediction made when the
  // frame was offered is replaced by one for the table as the frame's lookups see it, once
  // the cycle of its parse result at the resolver is known (view_cycle: the last cycle whose
  // table writes the lookups see).
  bit deferred;
  longint unsigned view_cycle;
  bit changed;  // the deferred decision differs from the one made when the frame was offered
  // A reset may have taken the frame (the reset tests): it may be lost; if it leaves, it must
  // leave exactly as predicted. core_touched: taken by a core reset, so it must not leave
  // after the recovery.
  bit touched;
  bit core_touched;
  // Learning: the frame's source lookup missed (or moved) on a VLAN and port with learning
  // enabled, so it is a learn event (ita_mdl_learn); set by the model.
  bit learn_evt;

  function new(ita_frame f);
    frm          = f;
    parsed       = 1'b0;
    rsv_row      = 0;
    reason       = ita_pkg::DROP_NONE;
    drop_class   = DCLS_NONE;
    rx_counted   = 1'b0;
    rx_len       = 0;
    ing_bytes    = 0;
    replicated   = 1'b0;
    may_lose     = 1'b0;
    state        = ST_PENDING;
    alt          = null;
    chosen       = -1;
    deferred     = 1'b0;
    view_cycle   = 0;
    changed      = 1'b0;
    touched      = 1'b0;
    core_touched = 1'b0;
    learn_evt    = 1'b0;
  endfunction

  function ita_mdl_copy add_copy(ita_mdl_copy::kind_e k, int unsigned port, int unsigned queue,
                                 int unsigned qid);
    ita_mdl_copy c;
    c = new(this, k, port, queue, qid);
    copies.push_back(c);
    return c;
  endfunction

  // The first copy (the unicast destination of a forwarded frame), or null.
  function ita_mdl_copy first();
    return (copies.size() > 0) ? copies[0] : null;
  endfunction

  // Takes the decision of another prediction of the same frame (a deferred decision): parse,
  // descriptor, fate and copies; the frame, may_lose and state stay.
  function void take(ita_mdl_expect y);
    changed = (y.reason != reason) || (y.copies.size() != copies.size());
    if (!changed) begin
      foreach (copies[i]) begin
        if (y.copies[i].port != copies[i].port || y.copies[i].queue != copies[i].queue ||
            y.copies[i].reason != copies[i].reason)
          changed = 1'b1;
      end
    end
    pr = y.pr;
    desc = y.desc;
    rsv_row = y.rsv_row;
    parsed = y.parsed;
    reason = y.reason;
    drop_class = y.drop_class;
    rx_counted = y.rx_counted;
    rx_len = y.rx_len;
    ing_bytes = y.ing_bytes;
    replicated = y.replicated;
    learn_evt = y.learn_evt;
    copies = y.copies;
    foreach (copies[i]) begin
      copies[i].parent   = this;
      copies[i].may_lose = copies[i].may_lose | may_lose;
    end
    alt = y.alt;
    if (alt != null) begin
      foreach (alt.copies[i]) begin
        alt.copies[i].parent   = this;
        alt.copies[i].may_lose = alt.copies[i].may_lose | may_lose;
      end
    end
  endfunction

  function bit delivered();
    return reason == ita_pkg::DROP_NONE;
  endfunction

  // Copies still expected at egress.
  function int unsigned pending_copies();
    int unsigned n;
    n = 0;
    foreach (copies[i]) if (copies[i].state == ita_mdl_copy::CS_PENDING) n++;
    return n;
  endfunction

  function int unsigned received_copies();
    int unsigned n;
    n = 0;
    foreach (copies[i]) if (copies[i].state == ita_mdl_copy::CS_RECEIVED) n++;
    return n;
  endfunction

  // The frame state from its copies' states, once the frame is placed (not dropped).
  function void update_state();
    int unsigned pend;
    int unsigned got;
    if (state inside {ST_DROPPED, ST_UNDECIDED, ST_WITHDRAWN}) return;
    pend = 0;
    got  = 0;
    foreach (copies[i]) begin
      if (copies[i].state == ita_mdl_copy::CS_PENDING) pend++;
      if (copies[i].state == ita_mdl_copy::CS_RECEIVED) got++;
    end
    if (alt != null) begin
      foreach (alt.copies[i]) begin
        if (alt.copies[i].state == ita_mdl_copy::CS_PENDING) pend++;
        if (alt.copies[i].state == ita_mdl_copy::CS_RECEIVED) got++;
      end
    end
    if (pend != 0) state = ST_PENDING;
    else if (got != 0) state = ST_RECEIVED;
    else begin
      // No copy left: dropped as predicted when every copy has its own drop reason (for
      // example a flood whose only member port has transmit disabled), else lost.
      state = ST_DROPPED;
      foreach (copies[i]) if (copies[i].state != ita_mdl_copy::CS_DROPPED) state = ST_LOST;
    end
  endfunction

  function string brief();
    string s;
    if (!delivered()) return $sformatf("%s -> drop %s", frm.brief(), reason.name());
    s = frm.brief();
    if (copies.size() == 1) return $sformatf("%s -> %s", s, copies[0].brief());
    s = $sformatf("%s -> %0d copies", s, copies.size());
    foreach (copies[i]) begin
      if (i >= 9) begin
        s = {s, " ..."};
        break;
      end
      s = {
        s,
        $sformatf(
            " [%0d.%0d%s]", copies[i].port, copies[i].queue, copies[i].delivered() ? "" : " drop"
        )
      };
    end
    if (alt != null) s = {s, " or, either-way, ", alt.brief()};
    return s;
  endfunction
endclass : ita_mdl_expect
