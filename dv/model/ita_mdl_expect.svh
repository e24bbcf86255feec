// ita_mdl_expect: the reference model's prediction for one offered frame: its parse, its
// descriptor, where it is counted and dropped, or the egress port, queue and bytes it must
// leave with. The scoreboard keeps it and marks what happened to it.
class ita_mdl_expect;
  typedef enum int unsigned {
    DCLS_NONE = 0,  // not dropped
    DCLS_ING  = 1,  // dropped by the aggregator (drop_ing events)
    DCLS_CORE = 2   // dropped in the pipeline (drop_core events, from BM or PED)
  } drop_class_e;
  typedef enum int unsigned {
    ST_PENDING   = 0,  // expected at egress, not seen yet
    ST_RECEIVED  = 1,  // seen at egress, matched
    ST_LOST      = 2,  // expected but taken as dropped for a reason the model cannot time
    ST_DROPPED   = 3,  // dropped as predicted, never expected at egress
    ST_UNDECIDED = 4,  // the decision waits for the cycle of the frame's lookups (deferred)
    ST_WITHDRAWN = 5   // taken back by the test before it was driven
  } state_e;

  ita_frame frm;
  ita_pkg::parse_result_t pr;
  ita_pkg::pkt_desc_t desc;
  int unsigned rsv_row;  // precedence row of the resolver (ita_mdl_resolver::row_e), 0 if none
  bit parsed;  // the frame reached the parser
  ita_pkg::drop_reason_e reason;  // reason it is counted with, DROP_NONE when delivered
  drop_class_e drop_class;
  bit rx_counted;  // counted as received by the aggregator
  int unsigned rx_len;  // length the aggregator passes on (truncated)
  int unsigned dst_port;
  int unsigned dst_queue;
  int unsigned qid;
  byte unsigned exp_data[$];  // bytes expected at egress
  bit cmp_skip[$];  // 1 = byte not compared (trap timestamp)
  bit may_lose;  // a drop the model cannot time may take it
  state_e state;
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

  function new(ita_frame f);
    frm          = f;
    parsed       = 1'b0;
    rsv_row      = 0;
    reason       = ita_pkg::DROP_NONE;
    drop_class   = DCLS_NONE;
    rx_counted   = 1'b0;
    rx_len       = 0;
    may_lose     = 1'b0;
    state        = ST_PENDING;
    deferred     = 1'b0;
    view_cycle   = 0;
    changed      = 1'b0;
    touched      = 1'b0;
    core_touched = 1'b0;
  endfunction

  // Takes the decision of another prediction of the same frame (a deferred decision): parse,
  // descriptor, fate, destination and egress bytes; the frame, may_lose and state stay.
  function void take(ita_mdl_expect y);
    changed    = (y.reason != reason) || (y.delivered() && (y.dst_port != dst_port ||
                                                            y.dst_queue != dst_queue));
    pr = y.pr;
    desc = y.desc;
    rsv_row = y.rsv_row;
    parsed = y.parsed;
    reason = y.reason;
    drop_class = y.drop_class;
    rx_counted = y.rx_counted;
    rx_len = y.rx_len;
    dst_port = y.dst_port;
    dst_queue = y.dst_queue;
    qid = y.qid;
    exp_data = y.exp_data;
    cmp_skip = y.cmp_skip;
  endfunction

  function bit delivered();
    return reason == ita_pkg::DROP_NONE;
  endfunction

  // Compares an egress frame with the prediction; returns "" when equal, else why not.
  function string compare(ita_frame got);
    if (got.data.size() != exp_data.size())
      return $sformatf("length %0d, expected %0d", got.data.size(), exp_data.size());
    foreach (exp_data[i]) begin
      if (cmp_skip[i]) continue;
      if (got.data[i] != exp_data[i])
        return $sformatf("byte %0d is %02x, expected %02x", i, got.data[i], exp_data[i]);
    end
    return "";
  endfunction

  function string brief();
    if (delivered()) return $sformatf("%s -> port %0d queue %0d", frm.brief(), dst_port, dst_queue);
    return $sformatf("%s -> drop %s", frm.brief(), reason.name());
  endfunction
endclass : ita_mdl_expect
