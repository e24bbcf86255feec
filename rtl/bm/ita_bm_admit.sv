// ita_bm_admit: joins each written frame with its descriptor and admits or drops it.
//
// Function: frames and descriptors arrive in the same order, without tags; the join takes
// the heads of the frame record FIFO and the descriptor FIFO together (at most one frame per
// cycle) and asserts that they belong together (source port, and length for a frame without
// error mark). The frame is dropped, with exactly one reason, in this order of precedence:
//   error mark on the last word: DROP_OVERSIZE (truncated) or DROP_MAC_ERROR;
//   descriptor action ACT_DROP: the descriptor's drop reason;
//   descriptor action ACT_GROUP: DROP_EMPTY_GROUP (no replicator in this release; asserted
//     never to arrive);
//   a cell could not be allocated: DROP_BUF_EXHAUSTED;
//   no free packet descriptor in QM: DROP_NO_DESCRIPTOR;
// otherwise it is enqueued to QM. A dropped frame with cells goes to the walk queue. The
// free-descriptor count of QM lags one enqueue (QM updates it the cycle after it takes one),
// so the enqueue issued in the previous cycle is subtracted here.
// Latency: the join is combinational on the FIFO heads; o_enq, o_res_credit, the events and
// the interrupt pulses are registered (one cycle after the join).
// Handshakes: a join that needs the walk queue waits while it is full. o_enq has no ready.
module ita_bm_admit
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_bm_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    // Frame records
    input  logic      i_rec_vld,
    input  bm_rec_t   i_rec,
    output logic      o_rec_pop,
    // Descriptors
    input  logic      i_desc_vld,
    input  pkt_desc_t i_desc,
    output logic      o_desc_pop,
    output logic      o_res_credit,     // descriptor slot freed (pulse)
    // Queue manager
    input  pd_cnt_t   i_pd_free,
    output enq_req_t  o_enq,
    // Walk queue
    input  logic      i_wq_full,
    output logic      o_wq_push,
    output bm_walk_t  o_wq,
    // Events
    output cnt_evt_t  o_evt_drop,
    output cnt_evt_t  o_evt_qdrop,
    output logic      o_irq_exhausted,
    output logic      o_irq_no_pd
);

  localparam int unsigned QW = $clog2(CFG.NQUEUES);

  if (!cfg_check(CFG)) begin : g_cfg_error
    $error("ita_bm_admit: configuration not supported");
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // The descriptor fields for the replicator (group, copy, mirror), the VLAN and the traffic
  // class are not used by the buffer manager in this release.
  pkt_desc_t    desc;
  /* verilator lint_on UNUSEDSIGNAL */

  logic         join_rdy;
  logic         go;
  logic         drop;
  drop_reason_e reason;
  logic         pd_ok;
  logic         needs_walk;
  logic         qdrop;
  enq_req_t     enq_r;
  cnt_evt_t     evt_drop_r;
  cnt_evt_t     evt_qdrop_r;
  logic         credit_r;
  logic         irq_ex_r;
  logic         irq_pd_r;
  qid_t         qid;

  assign desc     = i_desc;
  assign join_rdy = i_rec_vld && i_desc_vld;

  // The enqueue of the previous cycle is not yet in QM's free count.
  assign pd_ok    = (i_pd_free > pd_cnt_t'(enq_r.vld));

  always_comb begin
    drop   = 1'b1;
    reason = DROP_NONE;
    if (i_rec.info.err) begin
      reason = i_rec.info.err_trunc ? DROP_OVERSIZE : DROP_MAC_ERROR;
    end else if (desc.action == ACT_DROP) begin
      reason = desc.drop_reason;
    end else if (desc.action != ACT_FORWARD) begin
      reason = DROP_EMPTY_GROUP;
    end else if (i_rec.exhausted) begin
      reason = DROP_BUF_EXHAUSTED;
    end else if (!pd_ok) begin
      reason = DROP_NO_DESCRIPTOR;
    end else begin
      drop = 1'b0;
    end
  end

  // A forwarded frame dropped for want of buffer resources counts against its queue.
  assign qdrop = drop && (desc.action == ACT_FORWARD) && !i_rec.info.err &&
      ((reason == DROP_BUF_EXHAUSTED) || (reason == DROP_NO_DESCRIPTOR));

  assign needs_walk = drop && (i_rec.ncells != '0);
  assign go = join_rdy && !(needs_walk && i_wq_full);

  assign o_rec_pop = go;
  assign o_desc_pop = go;
  assign o_wq_push = go && needs_walk;
  always_comb begin
    o_wq        = '0;
    o_wq.head   = i_rec.head;
    o_wq.ncells = i_rec.ncells;
  end

  // Global queue id: port * NQUEUES + queue, NQUEUES a power of two.
  assign qid = qid_t'((32'(desc.dst_port) << QW) | (32'(desc.dst_queue) & (CFG.NQUEUES - 1)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enq_r.vld       <= 1'b0;
      evt_drop_r.vld  <= 1'b0;
      evt_qdrop_r.vld <= 1'b0;
      credit_r        <= 1'b0;
      irq_ex_r        <= 1'b0;
      irq_pd_r        <= 1'b0;
    end else begin
      enq_r.vld       <= go && !drop;
      evt_drop_r.vld  <= go && drop;
      evt_qdrop_r.vld <= go && qdrop;
      credit_r        <= go;
      irq_ex_r        <= go && (reason == DROP_BUF_EXHAUSTED);
      irq_pd_r        <= go && (reason == DROP_NO_DESCRIPTOR);
    end
  end

  always_ff @(posedge i_clk) begin
    if (go) begin
      enq_r.port            <= desc.dst_port;
      enq_r.queue           <= desc.dst_queue;
      enq_r.pkt.head        <= i_rec.head;
      enq_r.pkt.ncells      <= i_rec.ncells;
      enq_r.pkt.len         <= i_rec.info.len;
      enq_r.pkt.mcast       <= 1'b0;
      enq_r.pkt.rw          <= desc.rw;
      enq_r.pkt.present     <= desc.present;
      enq_r.pkt.off         <= desc.off;
      enq_r.pkt.src_port    <= desc.src_port;
      enq_r.pkt.trap_reason <= desc.trap_reason;
      enq_r.pkt.drop_reason <= desc.drop_reason;
      enq_r.pkt.trace       <= desc.trace;
      enq_r.pkt.trace_id    <= desc.trace_id;
      enq_r.pkt.ts_in       <= desc.ts;
      enq_r.pkt.ts_enq      <= '0;
      evt_drop_r.idx        <= 8'(reason);
      evt_drop_r.bytes      <= i_rec.info.len;
      evt_qdrop_r.idx       <= 8'(qid);
      evt_qdrop_r.bytes     <= i_rec.info.len;
    end
  end

  assign o_enq           = enq_r;
  assign o_evt_drop      = evt_drop_r;
  assign o_evt_qdrop     = evt_qdrop_r;
  assign o_res_credit    = credit_r;
  assign o_irq_exhausted = irq_ex_r;
  assign o_irq_no_pd     = irq_pd_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  a_join_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      go |-> (i_rec.info.src_port == desc.src_port))
  else
    $error(
        "ita_bm_admit: descriptor of port %0d joined with a frame of port %0d",
        desc.src_port,
        i_rec.info.src_port
    );
  a_join_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      go && !i_rec.info.err |-> (i_rec.info.len == desc.len))
  else
    $error(
        "ita_bm_admit: descriptor length %0d joined with a frame of %0d bytes",
        desc.len,
        i_rec.info.len
    );
  a_no_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      go |-> (desc.action == ACT_FORWARD) || (desc.action == ACT_DROP))
  else $error("ita_bm_admit: descriptor action %0d is not handled in this release", desc.action);
  a_drop_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      go && (desc.action == ACT_DROP) |-> (desc.drop_reason != DROP_NONE))
  else $error("ita_bm_admit: drop descriptor without a drop reason");
  a_dest_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      go && !drop |-> (32'(desc.dst_port) <= CFG.NPORTS) &&
      (32'(desc.dst_queue) < CFG.NQUEUES))
  else $error("ita_bm_admit: destination queue out of range");
  a_enq_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) go && !drop |-> (i_rec.ncells != '0))
  else $error("ita_bm_admit: enqueue of a frame without cells");
  a_pd_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_enq.vld |-> (i_pd_free != '0))
  else $error("ita_bm_admit: enqueue issued with no free descriptor");

endmodule : ita_bm_admit
