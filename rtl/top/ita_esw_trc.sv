// ita_esw_trc: packet-trace taps of the top-level signals that carry a traced frame's flag and
// its stage's decision in the same cycle (specification, chapter "Packet tracer"): PRS at the
// parse result, RSV at the packet descriptor, ENQ at the enqueue request taken by QM, DEQ at
// the dequeue response. The other stages' taps come from their units (ING, EM and LPM from
// the resolver, BM and MCR from the buffer manager, EDIT and TX from the editor).
// Latency: each tap is registered once: the record leaves one cycle after its event.
// Handshakes: none; a tap is a one-cycle record, taken by the tracer without back-pressure.
module ita_esw_trc
  import ita_cfg_pkg::*;
  import ita_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    // Timestamp of the control unit (the enqueue timestamp QM writes, the dequeue's time)
    input  ts_t           i_ts,
    // Parse result (PRS to RSV)
    input  logic          i_res_vld,
    input  parse_result_t i_res,
    // Packet descriptor (RSV to BM)
    input  logic          i_desc_vld,
    input  pkt_desc_t     i_desc,
    // Enqueue request taken by QM, dequeue response of QM
    input  enq_req_t      i_enq,
    input  deq_rsp_t      i_deq_rsp,
    // Taps TRC_PRS, TRC_RSV, TRC_ENQ, TRC_DEQ
    output trc_tap_t      o_trc_prs,
    output trc_tap_t      o_trc_rsv,
    output trc_tap_t      o_trc_enq,
    output trc_tap_t      o_trc_deq
);

  trc_tap_t trc_prs_nxt;
  trc_tap_t trc_rsv_nxt;
  trc_tap_t trc_enq_nxt;
  trc_tap_t trc_deq_nxt;

  always_comb begin : p_trc_prs
    trc_prs_t rec;
    rec.present      = i_res.present;
    rec.mal_cause    = i_res.mal_cause;
    rec.fragmented   = i_res.fragmented;
    rec.parse_stop   = i_res.parse_stop;
    rec.ethertype    = i_res.ethertype;
    rec.ip_proto     = i_res.ip_proto;
    rec.ttl          = i_res.ttl;
    rec.outer_vid    = i_res.present[HDR_VLAN0] ? i_res.vlan0_tci[VID_W-1:0] : '0;
    trc_prs_nxt.vld  = i_res_vld && i_res.meta.trace;
    trc_prs_nxt.id   = i_res.meta.trace_id;
    trc_prs_nxt.last = 1'b0;
    trc_prs_nxt.data = TRC_DATA_W'(rec);
  end

  always_comb begin : p_trc_rsv
    trc_rsv_t rec;
    rec.action       = i_desc.action;
    rec.dst_port     = i_desc.dst_port;
    rec.dst_queue    = i_desc.dst_queue;
    rec.group        = i_desc.group;
    rec.drop_reason  = i_desc.drop_reason;
    rec.trap_reason  = i_desc.trap_reason;
    rec.copy_cpu     = i_desc.copy_cpu;
    rec.mirror       = i_desc.mirror;
    rec.routed       = i_desc.rw.routed;
    rec.nhop         = i_desc.rw.nhop;
    rec.vid          = i_desc.vid;
    rec.tc           = i_desc.tc;
    trc_rsv_nxt.vld  = i_desc_vld && i_desc.trace;
    trc_rsv_nxt.id   = i_desc.trace_id;
    trc_rsv_nxt.last = 1'b0;
    trc_rsv_nxt.data = TRC_DATA_W'(rec);
  end

  // The enqueue timestamp is the one QM writes into the packet (i_ts of the enqueue cycle).
  always_comb begin : p_trc_enq
    trc_enq_t rec;
    rec.port         = i_enq.port;
    rec.queue        = i_enq.queue;
    rec.mcast        = i_enq.pkt.mcast;
    rec.head         = i_enq.pkt.head;
    rec.ncells       = i_enq.pkt.ncells;
    rec.ts_enq       = i_ts[23:0];
    trc_enq_nxt.vld  = i_enq.vld && i_enq.pkt.trace;
    trc_enq_nxt.id   = i_enq.pkt.trace_id;
    trc_enq_nxt.last = 1'b0;
    trc_enq_nxt.data = TRC_DATA_W'(rec);
  end

  // Sojourn: the response cycle's timestamp minus the enqueue timestamp, saturated.
  always_comb begin : p_trc_deq
    trc_deq_t rec;
    ts_t      soj;
    soj              = i_ts - i_deq_rsp.pkt.ts_enq;
    rec.port         = i_deq_rsp.port;
    rec.queue        = i_deq_rsp.queue;
    rec.head         = i_deq_rsp.pkt.head;
    rec.len          = i_deq_rsp.pkt.len;
    rec.sojourn      = (soj[TS_W-1:24] != '0) ? '1 : soj[23:0];
    trc_deq_nxt.vld  = i_deq_rsp.vld && i_deq_rsp.pkt.trace;
    trc_deq_nxt.id   = i_deq_rsp.pkt.trace_id;
    trc_deq_nxt.last = 1'b0;
    trc_deq_nxt.data = TRC_DATA_W'(rec);
  end

  // Each tap registered once: its valid bit with reset (control), its record with an enable.
  localparam int unsigned NT = 4;  // taps of this module: PRS, RSV, ENQ, DEQ
  trc_tap_t tap_nxt[NT];
  trc_tap_t tap_out[NT];

  assign tap_nxt[0] = trc_prs_nxt;
  assign tap_nxt[1] = trc_rsv_nxt;
  assign tap_nxt[2] = trc_enq_nxt;
  assign tap_nxt[3] = trc_deq_nxt;

  for (genvar t = 0; t < NT; t++) begin : g_tap
    logic     vld_r;
    trc_tap_t rec_r;
    logic     unused_rec_vld;  // the record's own vld bit: vld_r carries it, with reset

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        vld_r <= 1'b0;
      end else begin
        vld_r <= tap_nxt[t].vld;
      end
    end

    always_ff @(posedge i_clk) begin
      if (tap_nxt[t].vld) rec_r <= tap_nxt[t];
    end

    assign unused_rec_vld = rec_r.vld;
    assign tap_out[t] = '{vld: vld_r, id: rec_r.id, last: rec_r.last, data: rec_r.data};
  end

  assign o_trc_prs = tap_out[0];
  assign o_trc_rsv = tap_out[1];
  assign o_trc_enq = tap_out[2];
  assign o_trc_deq = tap_out[3];

  // The parse result's and the descriptor's fields that no record holds.
  logic unused_fields;
  assign unused_fields = ^{i_res, i_desc};

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  a_prs_from_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trc_prs.vld |-> $past(
      i_res_vld && i_res.meta.trace
  ))
  else $error("ita_esw_trc: parse-result record without a traced parse result");

  a_rsv_from_desc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trc_rsv.vld |-> $past(
      i_desc_vld && i_desc.trace
  ))
  else $error("ita_esw_trc: descriptor record without a traced descriptor");

endmodule : ita_esw_trc
