// ita_mdl_copy: one output of a frame as the reference model predicts it: the egress port and
// queue, the exact bytes after the edits, what made the copy (the unicast destination, a
// replication-list entry of a group, the mirror copy or the copy to the CPU port), and its own
// fate. A frame that the resolver forwards has one copy; a frame replicated by the
// multicast replicator has one copy per replication-list entry, plus the mirror and CPU
// copies. The scoreboard keeps each pending copy in the order list of its egress port and
// queue and marks what happened to it.
typedef class ita_mdl_expect;

class ita_mdl_copy;
  typedef enum int unsigned {
    CK_UNICAST = 0,  // the resolver's unicast destination (also a trap to the CPU port)
    CK_GROUP   = 1,  // a replication-list entry of the frame's group (flood or multicast)
    CK_MIRROR  = 2,  // the copy to the mirror port and queue
    CK_CPU     = 3   // the copy-to-CPU copy (TRAP_COPY)
  } kind_e;
  typedef enum int unsigned {
    CS_PENDING  = 0,  // expected at egress, not seen yet
    CS_RECEIVED = 1,  // seen at egress, matched
    CS_LOST     = 2,  // expected but not seen (allowed only with may_lose or optional)
    CS_DROPPED  = 3   // dropped as predicted (its own drop reason), never seen at egress
  } cstate_e;

  ita_mdl_expect parent;
  kind_e kind;
  int unsigned port;
  int unsigned queue;
  int unsigned qid;
  int unsigned rep_idx;  // CK_GROUP: replication-list entry that made the copy
  // Enqueued by the multicast replicator (every copy of a replicated frame); such copies keep
  // arrival order with the unicast frames of their ingress port in each egress queue.
  bit mc;
  // What the copy's packet descriptor carries for the editor and the trap header
  ita_pkg::rewrite_t rw;
  ita_pkg::trap_reason_e trap_reason;
  ita_pkg::drop_reason_e drop_reason;
  byte unsigned exp_data[$];  // bytes expected at egress
  // The edits applied to the copy (ita_mdl_editor::egress_bytes; the editor's trace record)
  ita_pkg::vlan_op_e ed_vlan_op;
  ita_pkg::vlan_op_e ed_vlan1_op;
  ita_pkg::mpls_op_e ed_mpls_op;
  bit [7:0] ed_ttl;
  bit [11:0] ed_vid;
  bit cmp_skip[$];  // 1 = byte not compared (trap header timestamp)
  ita_pkg::drop_reason_e reason;  // DROP_NONE, or the copy's own drop (transmit disabled)
  // A drop the model cannot time (admission of the copy, buffer exhaustion) may take it.
  bit may_lose;
  // The copy belongs to one of two alternative predictions of its frame (a decision that the
  // timing of learning leaves open, see ita_mdl_expect::alt): it may or may not leave.
  bit optional;
  int unsigned alt_id;  // 0: the main prediction, 1: the alternative
  cstate_e state;
  longint unsigned rx_seq;  // received: the number of frames its port had delivered before
  longint unsigned t_first;  // received: core cycle of its first egress beat

  function new(ita_mdl_expect p, kind_e k, int unsigned pt, int unsigned q, int unsigned id);
    parent      = p;
    kind        = k;
    port        = pt;
    queue       = q;
    qid         = id;
    rep_idx     = 0;
    mc          = 1'b0;
    rw          = '0;
    trap_reason = ita_pkg::TRAP_NONE;
    drop_reason = ita_pkg::DROP_NONE;
    reason      = ita_pkg::DROP_NONE;
    may_lose    = 1'b0;
    optional    = 1'b0;
    alt_id      = 0;
    state       = CS_PENDING;
    rx_seq      = 0;
    t_first     = 0;
    ed_vlan_op  = ita_pkg::VOP_NONE;
    ed_vlan1_op = ita_pkg::VOP_NONE;
    ed_mpls_op  = ita_pkg::MOP_NONE;
    ed_ttl      = '0;
    ed_vid      = '0;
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
    string k;
    case (kind)
      CK_UNICAST: k = "unicast";
      CK_GROUP:   k = $sformatf("group entry %0d", rep_idx);
      CK_MIRROR:  k = "mirror";
      default:    k = "cpu copy";
    endcase
    if (!delivered()) return $sformatf("%s copy to port %0d: drop %s", k, port, reason.name());
    return $sformatf(
        "%s copy to port %0d queue %0d%s%s",
        k,
        port,
        queue,
        mc ? " (mc)" : "",
        optional ? " (either-way)" : ""
    );
  endfunction
endclass : ita_mdl_copy
