// ita_mdl_trace: the packet tracer's records of one traced frame as the reference model
// predicts them, written from the chapter "Packet tracer" ("Stages and their taps", "What a
// frame leaves", "What a drop leaves", "Record RAM and its layout").
//
// records() takes the model's prediction of a traced inject frame (ita_mdl_expect, made by
// ita_mdl_switch::predict) and returns one ita_mdl_trace_rec per record the frame must leave:
// the stage, the trace id, LAST and the stage's record (trc_*_t of ita_pkg, zero-extended to
// 64 bits) with a care mask of the bits the model predicts. Not predicted (care 0), because
// the chapter gives them no value the model can know: the timestamps (trc_ing_t.ts,
// trc_enq_t.ts_enq, trc_deq_t.sojourn, trc_tx_t.ts), cell pointers (head), the queue id and
// cells of a frame dropped at the join, the destination fields that a descriptor's action
// does not use (dst_port and dst_queue unless ACT_FORWARD, group unless ACT_GROUP), the traffic
// class of a directed inject frame, the VID of a copy whose tag operation neither pushes nor
// rewrites. The editor and transmit records
// follow the packet editor chapter ("Trace records"). The test checks
// cell pointers and timestamps for consistency between the records (chapter "Ordering").
//
// Drops that the chapter makes deterministic and that the model knows: closed[qid] marks a
// queue whose admission is closed (the buffer manager chapter: ALPHA 11 to 15 with RESERVE 0
// admits nothing), so a unicast frame to it leaves a BM record with DROP_ADMISSION and a copy
// to it an MCR record with DROP_ADMISSION, each with LAST. A traced frame that the aggregator
// drops (runt, invalid inject header) leaves one ING record with the drop reason and LAST.
class ita_mdl_trace_rec;
  ita_pkg::trc_stage_e        stage;
  int unsigned                id;
  bit                         last;
  bit                  [63:0] data;
  bit                  [63:0] care;  // model records: bits compared; read records: all ones
  bit                  [31:0] ts;  // read records: TS of the record word
  int unsigned                slot;  // read records: the slot it was read from
  ita_mdl_trace_rec           got;  // model records: the read record matched to it
  bit                         taken;  // read records: matched to a model record
  // Copy stages: the copy the record belongs to (model records), -1 for frame stages
  int                         copy_idx;
  // Model records: more than one read record equals it (copies that the record's fields do
  // not tell apart); its pairing with a copy is then not known (compare())
  bit                         ambiguous;

  function new(ita_pkg::trc_stage_e s, int unsigned i, bit l, bit [63:0] d, bit [63:0] c);
    stage     = s;
    id        = i;
    last      = l;
    data      = d;
    care      = c;
    ts        = 0;
    slot      = 0;
    got       = null;
    taken     = 1'b0;
    copy_idx  = -1;
    ambiguous = 1'b0;
  endfunction

  // A read record equals this model record where the model cares.
  function bit equals(ita_mdl_trace_rec r);
    return r.stage == stage && r.id == id && r.last == last && ((r.data ^ data) & care) == '0;
  endfunction

  // The record word of TBL_OBS_TRC_REC: DATA 63:0, ID 79:64, STAGE 83:80, LAST 84, VALID 85,
  // TS 127:96.
  static function ita_mdl_trace_rec from_word(bit [127:0] w, int unsigned slot);
    ita_mdl_trace_rec r;
    // Fields assigned one by one: Verilator 5.052 passes slices of a wide argument to a
    // constructor wrongly
    r       = new(ita_pkg::TRC_ING, 0, 1'b0, '0, '1);
    r.stage = ita_pkg::trc_stage_e'(w[83:80]);
    r.id    = w[79:64];
    r.last  = w[84];
    r.data  = w[63:0];
    r.ts    = w[127:96];
    r.slot  = slot;
    return r;
  endfunction

  function string brief();
    return $sformatf(
        "id %0d %s%s data %016h%s",
        id,
        (stage.name() != "") ? stage.name() : $sformatf(
            "stage %0d (not a stage)", int'(stage)
        ),
        last ? " LAST" : "",
        data,
        (care != '1) ? $sformatf(
            " care %016h", care
        ) : $sformatf(
            " ts %0d slot %0d", ts, slot
        )
    );
  endfunction
endclass : ita_mdl_trace_rec

class ita_mdl_trace;
  ita_mdl_cfg    cfg;
  ita_mdl_tables tbl;
  bit            closed[int unsigned];  // global queue id: admission closed (see the header)

  function new(ita_mdl_cfg c, ita_mdl_tables t);
    cfg = c;
    tbl = t;
  endfunction

  function bit is_closed(int unsigned qid);
    return closed.exists(qid) && closed[qid];
  endfunction

  // Cells of a frame of n bytes (64-byte cells, byte 0 of the frame in byte 0 of its first
  // cell: the buffer manager chapter).
  static function int unsigned cells(int unsigned n);
    return (n + 63) / 64;
  endfunction

  local function void add(ref ita_mdl_trace_rec q[$], input ita_pkg::trc_stage_e s,
                          input int unsigned id, input bit last, input bit [63:0] d,
                          input bit [63:0] c, input int copy_idx = -1);
    ita_mdl_trace_rec r;
    r = new(s, id, last, d, c);
    r.copy_idx = copy_idx;
    q.push_back(r);
  endfunction

  // The exact-match result of one lookup as the engine returns it (the exact-match chapter:
  // a miss returns all zero; where 0 table 0, 1 table 1, 2 CAM; loc {bucket, way} or the CAM
  // slot, which is the place index the model's tables keep).
  local function void em_result(int unsigned vid, bit [47:0] m, output bit hit,
                                output ita_pkg::em_dest_t dest, output bit [1:0] where,
                                output bit [13:0] loc);
    ita_pkg::em_entry_t e;
    bit [59:0] k;
    hit   = tbl.lookup_mac(vid, m, e);
    dest  = '0;
    where = '0;
    loc   = '0;
    if (!hit) return;
    dest = e.dest;
    k = ita_mdl_tables::mac_key(vid, m);
    if (tbl.slot_tbl.exists(k)) begin
      where = 2'(tbl.slot_tbl[k]);
      loc   = 14'(tbl.slot_idx[k]);
    end
  endfunction

  // Every record of a traced frame, in stage order (copies in the model's copy order).
  function void records(ita_mdl_expect x, ref ita_mdl_trace_rec q[$]);
    int unsigned id;
    int unsigned src;
    bit lkp;
    bit routable;
    bit join_drop;
    ita_pkg::drop_reason_e jreason;
    q.delete();
    if (!x.frm.trace || x.frm.src_port != cfg.cpu_port) return;
    id = x.frm.trace_id;
    // A traced inject frame that the aggregator drops: one ING record with the drop reason,
    // LAST; source port the CPU port, the header's mode, port and queue as decoded (compared
    // for a valid header only: the chapter does not give the decoding of an invalid one),
    // length the bytes received after the inject header, timestamp 0.
    if (x.drop_class == ita_mdl_expect::DCLS_ING) begin
      ita_pkg::trc_ing_t v;
      ita_pkg::trc_ing_t c;
      v = '0;
      c = '1;
      v.src_port = ita_pkg::port_t'(cfg.cpu_port);
      v.inj_mode = x.frm.inj_mode;
      v.inj_port = ita_pkg::port_t'(x.frm.inj_port);
      v.inj_queue = ita_pkg::queue_t'(x.frm.inj_queue);
      v.len = ita_pkg::len_t'(x.ing_bytes);
      v.drop_reason = x.reason;
      if (x.reason == ita_pkg::DROP_INJECT_HEADER) begin
        c.inj_port  = '0;
        c.inj_queue = '0;
      end else if (x.frm.inj_mode != ita_pkg::INJ_DIRECTED) begin
        c.inj_queue = '0;
      end
      add(q, ita_pkg::TRC_ING, id, 1'b1, 64'(v), 64'(c));
      return;
    end
    if (!x.rx_counted || !x.parsed) return;
    // ING
    begin
      ita_pkg::trc_ing_t v;
      ita_pkg::trc_ing_t c;
      v = '0;
      c = '1;
      v.src_port = ita_pkg::port_t'(x.pr.meta.src_port);
      v.inj_mode = x.pr.meta.inj_mode;
      v.inj_port = x.pr.meta.inj_port;
      v.inj_queue = x.pr.meta.inj_queue;
      v.len = x.pr.meta.len;
      v.drop_reason = ita_pkg::DROP_NONE;
      c.ts = '0;
      add(q, ita_pkg::TRC_ING, id, 1'b0, 64'(v), 64'(c));
    end
    // PRS
    begin
      ita_pkg::trc_prs_t v;
      ita_pkg::trc_prs_t c;
      v = '0;
      c = '1;
      v.present = x.pr.present;
      v.mal_cause = x.pr.malformed ? x.pr.mal_cause : ita_pkg::MAL_NONE;
      v.fragmented = x.pr.fragmented;
      v.parse_stop = x.pr.parse_stop;
      v.ethertype = x.pr.ethertype;
      v.ip_proto = x.pr.ip_proto;
      v.ttl = x.pr.ttl;
      v.outer_vid = x.pr.present[ita_pkg::HDR_VLAN0] ? x.pr.vlan0_tci[11:0] : '0;
      // Fields of headers that are not present are not fixed by the parser chapter
      if (!(x.pr.present[ita_pkg::HDR_IPV4] || x.pr.present[ita_pkg::HDR_IPV6])) begin
        c.ip_proto = '0;
        c.ttl = '0;
      end
      add(q, ita_pkg::TRC_PRS, id, 1'b0, 64'(v), 64'(c));
    end
    // EM: both lookups, unless malformed, a bad inject header or a directed inject frame
    // (the action resolver chapter); the key is the ingress VID with DA and SA.
    src = (x.pr.meta.inj_mode == ita_pkg::INJ_PIPELINE) ? x.pr.meta.inj_port : x.pr.meta.src_port;
    lkp = !x.pr.malformed && x.pr.meta.inj_mode != ita_pkg::INJ_DIRECTED &&
        x.rsv_row != ita_mdl_resolver::ROW_INJECT_HEADER;
    if (lkp) begin
      ita_pkg::trc_em_t v;
      int unsigned vid;
      vid = x.desc.vid;
      v   = '0;
      em_result(vid, x.pr.mac_da, v.dst_hit, v.dst_dest, v.dst_where, v.dst_loc);
      em_result(vid, x.pr.mac_sa, v.src_hit, v.src_dest, v.src_where, v.src_loc);
      add(q, ita_pkg::TRC_EM, id, 1'b0, 64'(v), '1);
    end
    // LPM: DA is the router MAC, MPLS label, else IPv4, else IPv6 (the VLAN's routing enable
    // is not a condition of the lookup)
    routable = x.pr.present[ita_pkg::HDR_MPLS0] || x.pr.present[ita_pkg::HDR_IPV4] ||
        x.pr.present[ita_pkg::HDR_IPV6];
    if (lkp && x.pr.mac_da == tbl.router_mac && routable) begin
      ita_pkg::trc_lpm_t v;
      bit [63:0] key;
      int unsigned nh;
      v = '0;
      if (x.pr.present[ita_pkg::HDR_MPLS0]) begin
        v.family = ita_pkg::LPM_MPLS;
        key = {x.pr.mpls0[31:12], 44'd0};
      end else if (x.pr.present[ita_pkg::HDR_IPV4]) begin
        v.family = ita_pkg::LPM_IPV4;
        key = {x.pr.ip_dst[31:0], 32'd0};
      end else begin
        v.family = ita_pkg::LPM_IPV6;
        key = x.pr.ip_dst[127:64];
      end
      v.hit  = tbl.lpm(int'(v.family), key, nh);
      v.nhop = v.hit ? ita_pkg::nhop_t'(nh) : '0;
      add(q, ita_pkg::TRC_LPM, id, 1'b0, 64'(v), '1);
    end
    // RSV: the descriptor
    begin
      ita_pkg::trc_rsv_t v;
      ita_pkg::trc_rsv_t c;
      v = '0;
      c = '1;
      v.action = x.desc.action;
      v.dst_port = x.desc.dst_port;
      v.dst_queue = x.desc.dst_queue;
      v.group = x.desc.group;
      v.drop_reason = x.desc.drop_reason;
      v.trap_reason = x.desc.trap_reason;
      v.copy_cpu = x.desc.copy_cpu;
      v.mirror = x.desc.mirror;
      v.routed = x.desc.rw.routed;
      v.nhop = x.desc.rw.nhop;
      v.vid = x.desc.vid;
      v.tc = x.desc.tc;
      if (x.desc.action != ita_pkg::ACT_FORWARD) begin
        c.dst_port  = '0;
        c.dst_queue = '0;
      end
      if (x.desc.action != ita_pkg::ACT_GROUP) c.group = '0;
      // The resolver chapter gives a directed inject frame's traffic class no value of its own
      // (its queue is the inject queue): not compared
      if (x.pr.meta.inj_mode == ita_pkg::INJ_DIRECTED) c.tc = '0;
      add(q, ita_pkg::TRC_RSV, id, 1'b0, 64'(v), 64'(c));
    end
    // BM: a drop at the join (error marks first, then the descriptor's drop), else admitted
    join_drop = x.drop_class == ita_mdl_expect::DCLS_CORE &&
        (x.reason inside {ita_pkg::DROP_OVERSIZE, ita_pkg::DROP_MAC_ERROR} ||
         x.desc.action == ita_pkg::ACT_DROP);
    jreason = x.reason;
    if (join_drop) begin
      ita_pkg::trc_bm_t v;
      ita_pkg::trc_bm_t c;
      v = '0;
      c = '1;
      v.admitted = 1'b0;
      v.drop_reason = jreason;
      c.qid = '0;
      c.head = '0;
      c.ncells = '0;
      c.mcast = '0;
      add(q, ita_pkg::TRC_BM, id, 1'b1, 64'(v), 64'(c));
      return;
    end
    if (!x.replicated) begin
      ita_mdl_copy u;
      ita_pkg::trc_bm_t v;
      ita_pkg::trc_bm_t c;
      u = x.first();
      if (u == null) return;
      v = '0;
      c = '1;
      v.qid = ita_pkg::qid_t'(u.qid);
      v.ncells = ita_pkg::CELL_W'(cells(x.rx_len));
      c.head = '0;
      if (is_closed(u.qid)) begin
        v.admitted = 1'b0;
        v.drop_reason = ita_pkg::DROP_ADMISSION;
        c.ncells = '0;
        add(q, ita_pkg::TRC_BM, id, 1'b1, 64'(v), 64'(c));
        return;
      end
      v.admitted = 1'b1;
      v.drop_reason = ita_pkg::DROP_NONE;
      add(q, ita_pkg::TRC_BM, id, 1'b0, 64'(v), 64'(c));
      copy_records(x, u, 0, q);
      return;
    end
    // Handed to the replicator: admitted, mcast, queue id 0
    begin
      ita_pkg::trc_bm_t v;
      ita_pkg::trc_bm_t c;
      v = '0;
      c = '1;
      v.admitted = 1'b1;
      v.mcast = 1'b1;
      v.drop_reason = ita_pkg::DROP_NONE;
      v.qid = '0;
      v.ncells = ita_pkg::CELL_W'(cells(x.rx_len));
      c.head = '0;
      add(q, ita_pkg::TRC_BM, id, 1'b0, 64'(v), 64'(c));
    end
    if (x.copies.size() == 0) begin
      // No copy at all: one MCR record, enqueued 0, DROP_EMPTY_GROUP, the rest zero
      ita_pkg::trc_mcr_t v;
      v = '0;
      v.drop_reason = ita_pkg::DROP_EMPTY_GROUP;
      add(q, ita_pkg::TRC_MCR, id, 1'b1, 64'(v), '1);
      return;
    end
    foreach (x.copies[i]) begin
      ita_mdl_copy cp;
      ita_pkg::trc_mcr_t v;
      ita_pkg::trc_mcr_t c;
      bit drop;
      cp = x.copies[i];
      drop = is_closed(cp.qid);
      v = '0;
      c = '1;
      v.enq = !drop;
      v.drop_reason = drop ? ita_pkg::DROP_ADMISSION : ita_pkg::DROP_NONE;
      v.port = ita_pkg::port_t'(cp.port);
      v.queue = ita_pkg::queue_t'(cp.queue);
      v.vlan_op = cp.rw.vlan_op;
      v.vlan_vid = cp.rw.vlan_vid;
      v.trap_reason = cp.trap_reason;
      if (!(cp.rw.vlan_op inside {ita_pkg::VOP_PUSH, ita_pkg::VOP_REWRITE})) c.vlan_vid = '0;
      add(q, ita_pkg::TRC_MCR, id, drop, 64'(v), 64'(c), i);
      if (!drop) copy_records(x, cp, i, q);
    end
  endfunction

  // ENQ, DEQ, EDIT and TX of one copy (or of a unicast frame) that is enqueued.
  local function void copy_records(ita_mdl_expect x, ita_mdl_copy cp, int idx,
                                   ref ita_mdl_trace_rec q[$]);
    int unsigned id;
    id = x.frm.trace_id;
    begin
      ita_pkg::trc_enq_t v;
      ita_pkg::trc_enq_t c;
      v = '0;
      c = '1;
      v.port = ita_pkg::port_t'(cp.port);
      v.queue = ita_pkg::queue_t'(cp.queue);
      v.mcast = x.replicated;
      v.ncells = ita_pkg::CELL_W'(cells(x.rx_len));
      c.head = '0;
      c.ts_enq = '0;
      add(q, ita_pkg::TRC_ENQ, id, 1'b0, 64'(v), 64'(c), idx);
    end
    begin
      ita_pkg::trc_deq_t v;
      ita_pkg::trc_deq_t c;
      v = '0;
      c = '1;
      v.port = ita_pkg::port_t'(cp.port);
      v.queue = ita_pkg::queue_t'(cp.queue);
      v.len = ita_pkg::len_t'(x.rx_len);
      c.head = '0;
      c.sojourn = '0;
      add(q, ita_pkg::TRC_DEQ, id, 1'b0, 64'(v), 64'(c), idx);
    end
    // EDIT (the packet editor chapter, "Trace records"): the operations applied, routed for an
    // edited frame (0 on the CPU port), trap_hdr on the CPU port, len_out the edited length
    // without the trap header; a discarded frame (transmit disabled) has no editor record.
    if (cp.reason != ita_pkg::DROP_TX_DISABLED) begin
      ita_pkg::trc_edit_t v;
      int unsigned n;
      v = '0;
      n = cp.exp_data.size() - ((cp.port == cfg.cpu_port) ? ita_pkg::TRAP_HDR_B : 0);
      v.port = ita_pkg::port_t'(cp.port);
      v.routed = cp.rw.routed && (cp.port != cfg.cpu_port);
      v.vlan_op = cp.ed_vlan_op;
      v.vlan1_op = cp.ed_vlan1_op;
      v.mpls_op = cp.ed_mpls_op;
      v.trap_hdr = (cp.port == cfg.cpu_port);
      v.delta = 6'(int'(n) - int'(x.rx_len));
      v.len_out = ita_pkg::len_t'(n);
      v.ttl_out = cp.ed_ttl;
      v.vid_out = ita_pkg::vid_t'(cp.ed_vid);
      add(q, ita_pkg::TRC_EDIT, id, 1'b0, 64'(v), '1, idx);
    end
    // TX: the bytes of the transmit event, or a discarded frame: aborted, cause 2, its length
    begin
      ita_pkg::trc_tx_t v;
      ita_pkg::trc_tx_t c;
      v = '0;
      c = '1;
      v.port = ita_pkg::port_t'(cp.port);
      v.aborted = (cp.reason == ita_pkg::DROP_TX_DISABLED);
      v.len = ita_pkg::len_t'(v.aborted ? x.rx_len : cp.exp_data.size());
      v.cause = v.aborted ? 2'd2 : 2'd0;
      c.ts = '0;
      add(q, ita_pkg::TRC_TX, id, 1'b1, 64'(v), 64'(c), idx);
    end
  endfunction

  // Matches the read records of a frame (got, the records with its trace id) to the model's
  // (exp) and checks them against each other (chapter "Ordering"): every model record must
  // find an equal read record and every read record a model record; TS does not decrease
  // along the frame's stages ING to BM, nor from BM along a copy's MCR, ENQ, DEQ, EDIT and
  // TX; the head cell of BM, ENQ and DEQ is one cell; DEQ's sojourn is its response cycle
  // (TS - 1, the record reaches the tracer the cycle after the event) minus ENQ's ts_enq,
  // modulo 2^24. Returns the number of faults, each described in msgs.
  // pick: which of several equal read records a model record takes. Copies of one frame to
  // one port and queue leave records that differ only in what the model does not predict
  // (timestamps, cell pointers), so they cannot be told apart (the chapter tells copies apart
  // by port and queue; the editor and transmit records carry no queue, so there copies to one
  // port in different queues look alike too, and their order is the scheduler's). A model
  // record that another model record of the frame equals where both are predicted is
  // ambiguous: it must find a read record, but the checks between the records of its copy
  // (TS order, cells, sojourn) leave it out. PICK_FIRST: the
  // first in the order of got; PICK_OLDEST: model records in copy order take the read
  // record with the lowest TS (every record read, or the oldest kept: stop mode);
  // PICK_NEWEST: model records in reverse take the one with the highest TS (the newest kept:
  // wrap mode).
  typedef enum int unsigned {
    PICK_FIRST  = 0,
    PICK_OLDEST = 1,
    PICK_NEWEST = 2
  } pick_e;

  function int unsigned compare(ita_mdl_trace_rec exp[$], ita_mdl_trace_rec got[$],
                                ref string msgs[$], input pick_e pick = PICK_FIRST);
    int unsigned bad;
    ita_mdl_trace_rec frame_at[int unsigned];
    ita_mdl_trace_rec copy_at[int][int unsigned];
    bad = 0;
    foreach (exp[i]) exp[i].got = null;
    for (int k = 0; k < exp.size(); k++) begin
      int i;
      int best;
      i = (pick == PICK_NEWEST) ? exp.size() - 1 - k : k;
      best = -1;
      // Ambiguous: another model record of the frame looks the same where both are predicted
      // (found on the model side, as a read record of the other one may have been lost)
      exp[i].ambiguous = 1'b0;
      foreach (exp[o])
      if (o != i && exp[o].stage == exp[i].stage && exp[o].last == exp[i].last &&
          ((exp[o].data ^ exp[i].data) & exp[o].care & exp[i].care) == '0)
        exp[i].ambiguous = 1'b1;
      foreach (got[j]) begin
        if (got[j].taken || !exp[i].equals(got[j])) continue;
        if (best < 0 || (pick == PICK_OLDEST && got[j].ts < got[best].ts) ||
            (pick == PICK_NEWEST && got[j].ts > got[best].ts))
          best = j;
        if (pick == PICK_FIRST) break;
      end
      if (best >= 0) begin
        exp[i].got      = got[best];
        got[best].taken = 1'b1;
      end
    end
    foreach (exp[i]) begin
      if (exp[i].got == null) begin
        string s;
        s = "";
        foreach (got[j])
        if (got[j].stage == exp[i].stage) s = {s, "\n      read: ", got[j].brief()};
        msgs.push_back($sformatf("no read record equals %s%s", exp[i].brief(), s));
        bad++;
      end else if (exp[i].copy_idx < 0) begin
        frame_at[int'(exp[i].stage)] = exp[i].got;
      end else if (!exp[i].ambiguous) begin
        // A copy's records are checked against each other only where the pairing is known
        copy_at[exp[i].copy_idx][int'(exp[i].stage)] = exp[i].got;
      end
    end
    foreach (got[j]) begin
      if (!got[j].taken) begin
        msgs.push_back($sformatf("read record not predicted: %s", got[j].brief()));
        bad++;
      end
    end
    // Timestamps along the frame's stages
    begin
      longint last_ts;
      last_ts = -1;
      for (int unsigned s = 0; s <= int'(ita_pkg::TRC_BM); s++) begin
        if (!frame_at.exists(s)) continue;
        if (longint'(frame_at[s].ts) < last_ts) begin
          msgs.push_back($sformatf(
                         "TS %0d of %s before the frame's earlier stage (TS %0d)",
                         frame_at[s].ts,
                         frame_at[s].stage.name(),
                         last_ts
                         ));
          bad++;
        end
        last_ts = frame_at[s].ts;
      end
    end
    foreach (copy_at[c]) begin
      longint last_ts;
      bit [ita_pkg::CELL_W-1:0] head;
      bit have_head;
      have_head = 1'b0;
      last_ts   = frame_at.exists(int'(ita_pkg::TRC_BM)) ? frame_at[int'(ita_pkg::TRC_BM)].ts : -1;
      if (frame_at.exists(int'(ita_pkg::TRC_BM))) begin
        ita_pkg::trc_bm_t b;
        b = frame_at[int'(ita_pkg::TRC_BM)].data[$bits(ita_pkg::trc_bm_t)-1:0];
        head = b.head;
        have_head = b.admitted;
      end
      for (int unsigned s = int'(ita_pkg::TRC_MCR); s <= int'(ita_pkg::TRC_TX); s++) begin
        if (!copy_at[c].exists(s)) continue;
        if (longint'(copy_at[c][s].ts) < last_ts) begin
          msgs.push_back($sformatf(
                         "copy %0d: TS %0d of %s before the earlier stage's %0d",
                         c,
                         copy_at[c][s].ts,
                         copy_at[c][s].stage.name(),
                         last_ts
                         ));
          bad++;
        end
        last_ts = copy_at[c][s].ts;
      end
      if (copy_at[c].exists(int'(ita_pkg::TRC_ENQ))) begin
        ita_pkg::trc_enq_t e;
        e = copy_at[c][int'(ita_pkg::TRC_ENQ)].data[$bits(ita_pkg::trc_enq_t)-1:0];
        if (have_head && e.head != head) begin
          msgs.push_back($sformatf("copy %0d: ENQ head cell %0d, BM head cell %0d", c, e.head, head
                         ));
          bad++;
        end
        if (copy_at[c].exists(int'(ita_pkg::TRC_DEQ))) begin
          ita_pkg::trc_deq_t d;
          bit [23:0] soj;
          d   = copy_at[c][int'(ita_pkg::TRC_DEQ)].data[$bits(ita_pkg::trc_deq_t)-1:0];
          soj = 24'(copy_at[c][int'(ita_pkg::TRC_DEQ)].ts - 1 - e.ts_enq);
          if (d.head != e.head) begin
            msgs.push_back($sformatf(
                           "copy %0d: DEQ head cell %0d, ENQ head cell %0d", c, d.head, e.head));
            bad++;
          end
          if (d.sojourn != soj) begin
            msgs.push_back($sformatf(
                           "copy %0d: DEQ sojourn %0d, its TS %0d - 1 - ENQ ts_enq %0d = %0d",
                           c,
                           d.sojourn,
                           copy_at[c][int'(ita_pkg::TRC_DEQ)].ts,
                           e.ts_enq,
                           soj
                           ));
            bad++;
          end
        end
      end
    end
    return bad;
  endfunction

  // Slot order of records read in slot order (chapter "Packet tracer", "Ordering"): records
  // are in the RAM in the order they reached the tracer, by TS, and records with the same TS
  // in stage order (one record per stage and cycle, so the stages of one TS increase).
  // Returns the number of faults, each described in msgs.
  function int unsigned check_slot_order(ita_mdl_trace_rec got[$], ref string msgs[$]);
    int unsigned bad;
    bad = 0;
    for (int i = 1; i < got.size(); i++) begin
      if (got[i].ts > got[i-1].ts) continue;
      if (got[i].ts == got[i-1].ts && int'(got[i].stage) > int'(got[i-1].stage)) continue;
      msgs.push_back($sformatf("slot order: %s after %s", got[i].brief(), got[i-1].brief()));
      bad++;
    end
    return bad;
  endfunction

  // The MCR record of an enqueued copy reaches the tracer one cycle before the copy's ENQ
  // record (chapter "Packet tracer", "Ordering"), for the model records of one frame (exp)
  // after compare() matched them. Returns the number of faults.
  function int unsigned check_mcr_enq(ita_mdl_trace_rec exp[$], ref string msgs[$]);
    ita_mdl_trace_rec mcr[int];
    ita_mdl_trace_rec enq[int];
    int unsigned bad;
    bad = 0;
    foreach (exp[i]) begin
      if (exp[i].got == null || exp[i].copy_idx < 0) continue;
      if (exp[i].stage == ita_pkg::TRC_MCR) mcr[exp[i].copy_idx] = exp[i].got;
      if (exp[i].stage == ita_pkg::TRC_ENQ) enq[exp[i].copy_idx] = exp[i].got;
    end
    foreach (enq[c]) begin
      if (!mcr.exists(c)) continue;
      if (enq[c].ts != mcr[c].ts + 1) begin
        msgs.push_back(
            $sformatf("copy %0d: ENQ TS %0d, MCR TS %0d (one cycle before)", c, enq[c].ts, mcr[c].ts
            ));
        bad++;
      end
    end
    return bad;
  endfunction
endclass : ita_mdl_trace
