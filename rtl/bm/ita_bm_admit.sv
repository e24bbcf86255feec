// ita_bm_admit: joins each written frame with its descriptor and decides where it goes.
//
// Function: frames and descriptors arrive in the same order, without tags; the join takes the
// heads of the frame record and descriptor FIFOs together (at most one frame per cycle) and
// asserts that they belong together (source port; length for a frame without error mark).
// The frame is dropped with one reason, in this order of precedence: error mark on the last
// word (DROP_OVERSIZE when truncated, else DROP_MAC_ERROR); ACT_DROP (the descriptor's drop
// reason); a cell could not be allocated (DROP_BUF_EXHAUSTED). Otherwise a multicast frame
// (ACT_GROUP, or ACT_FORWARD with mirror or copy to CPU) is handed to the replicator and a
// unicast one becomes a request to the enqueue stage. A dropped frame with cells goes to the
// walk queue.
// Ordering: a unicast frame waits while an earlier frame of its source port is in the
// replicator (ita_bm_order), so frames of one source port enter the enqueue stage in arrival
// order. A join drop waits in a cycle in which the enqueue stage decides a unicast request
// (i_drop_block): the two share the event outputs and the walk queue.
// Latency: the join is combinational on the FIFO heads, as are the unicast request and the
// hand-over; o_res_credit, the drop events and the interrupt pulse one cycle after the join.
// Handshakes: o_u.vld/i_u_take, o_mc_frm.vld/i_mc_frm_rdy; room in the walk queue as an input
// (a multicast frame needs no room in the release queue: it has an entry per buffer cell).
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
    output logic      o_res_credit,    // descriptor slot freed (pulse)
    // Unicast request to the enqueue stage
    output enq_req_t  o_u,
    input  logic      i_u_take,
    // Multicast frame to the replicator
    output mc_frame_t o_mc_frm,
    input  logic      i_mc_frm_rdy,
    // Walk queue
    input  logic      i_wq_room,       // room for one more dropped frame (in-flight counted)
    output logic      o_wq_push,
    output bm_walk_t  o_wq,
    input  logic      i_drop_block,    // the enqueue stage decides a unicast request now
    // Copy requests taken by the enqueue stage (for the order per source port)
    input  logic      i_m_take,
    input  logic      i_m_last,        // ... the frame's last request
    input  port_t     i_m_port,        // ... its frame's source port
    // Packet-trace record of a traced frame dropped here or handed to the replicator
    output trc_tap_t  o_trc,
    // Events
    output cnt_evt_t  o_evt_drop,
    output cnt_evt_t  o_evt_qdrop,
    output logic      o_irq_exhausted
);

  localparam int unsigned QW = $clog2(CFG.NQUEUES);

  if (!cfg_check(CFG)) begin : g_cfg_error
    $error("ita_bm_admit: configuration not supported");
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // The group and mirror fields, the VLAN and the traffic class of the descriptor are for the
  // replicator (carried in o_mc_frm), not read here.
  pkt_desc_t                    desc;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                         join_rdy;
  logic                         go;
  logic                         drop;
  logic                         is_mc;
  drop_reason_e                 reason;
  logic                         needs_walk;
  logic                         qdrop;
  logic                         drop_ok;
  logic                         u_vld;
  logic                         u_take;
  logic                         handoff;
  logic         [2**PORT_W-1:0] src_pend;
  cnt_evt_t                     evt_drop_r;
  cnt_evt_t                     evt_qdrop_r;
  logic                         credit_r;
  logic                         irq_ex_r;
  qid_t                         qid;

  assign desc     = i_desc;
  assign join_rdy = i_rec_vld && i_desc_vld;

  always_comb begin
    drop   = 1'b1;
    reason = DROP_NONE;
    if (i_rec.info.err) begin
      reason = i_rec.info.err_trunc ? DROP_OVERSIZE : DROP_MAC_ERROR;
    end else if (desc.action == ACT_DROP) begin
      reason = desc.drop_reason;
    end else if (i_rec.exhausted) begin
      reason = DROP_BUF_EXHAUSTED;
    end else begin
      drop = 1'b0;
    end
  end

  // Frames with copies go to the replicator; the unicast copy of a forwarded frame that is
  // also mirrored or copied is one of them.
  assign is_mc = (desc.action == ACT_GROUP) ||
      ((desc.action == ACT_FORWARD) && (desc.mirror || desc.copy_cpu));

  // An exhausted forwarded frame (mirrored or copied or not) counts against its destination
  // queue; a group frame has no single queue.
  assign qdrop = drop && (desc.action == ACT_FORWARD) && !i_rec.info.err &&
      (reason == DROP_BUF_EXHAUSTED);

  assign needs_walk = drop && (i_rec.ncells != '0);
  assign drop_ok = !i_drop_block && (!needs_walk || i_wq_room);

  // The unicast request needs room in the walk queue too: the enqueue stage may drop it. It
  // waits while an earlier frame of its source port is in the replicator.
  assign u_vld = join_rdy && !drop && !is_mc && i_wq_room && !src_pend[desc.src_port];
  assign u_take = go && !drop && !is_mc;
  assign handoff = go && !drop && is_mc;

  ita_bm_order #(
      .CFG(CFG)
  ) u_order (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_u_take      (u_take),
      .i_u_port      (desc.src_port),
      .i_handoff     (handoff),
      .i_handoff_port(desc.src_port),
      .i_m_take      (i_m_take),
      .i_m_last      (i_m_last),
      .i_m_port      (i_m_port),
      .o_pend        (src_pend)
  );

  always_comb begin
    go = 1'b0;
    if (join_rdy) begin
      if (drop) begin
        go = drop_ok;
      end else if (is_mc) begin
        go = i_mc_frm_rdy;
      end else begin
        go = i_u_take;
      end
    end
  end

  assign o_rec_pop  = go;
  assign o_desc_pop = go;
  assign o_wq_push  = go && needs_walk;
  always_comb begin
    o_wq        = '0;
    o_wq.head   = i_rec.head;
    o_wq.ncells = i_rec.ncells;
  end

  // Unicast request: the packet as the queue manager stores it.
  always_comb begin
    o_u                 = '0;
    o_u.vld             = u_vld;
    o_u.port            = desc.dst_port;
    o_u.queue           = desc.dst_queue;
    o_u.pkt.head        = i_rec.head;
    o_u.pkt.ncells      = i_rec.ncells;
    o_u.pkt.len         = i_rec.info.len;
    o_u.pkt.mcast       = 1'b0;
    o_u.pkt.rw          = desc.rw;
    o_u.pkt.present     = desc.present;
    o_u.pkt.off         = desc.off;
    o_u.pkt.src_port    = desc.src_port;
    o_u.pkt.trap_reason = desc.trap_reason;
    o_u.pkt.drop_reason = desc.drop_reason;
    o_u.pkt.trace       = desc.trace;
    o_u.pkt.trace_id    = desc.trace_id;
    o_u.pkt.ts_in       = desc.ts;
    o_u.pkt.ts_enq      = '0;
  end

  // Multicast hand-over: the frame as written and its descriptor.
  always_comb begin
    o_mc_frm        = '0;
    o_mc_frm.vld    = join_rdy && !drop && is_mc;
    o_mc_frm.head   = i_rec.head;
    o_mc_frm.ncells = i_rec.ncells;
    o_mc_frm.len    = i_rec.info.len;
    o_mc_frm.desc   = desc;
  end

  // Global queue id: port * NQUEUES + queue, NQUEUES a power of two.
  assign qid = qid_t'((32'(desc.dst_port) << QW) | (32'(desc.dst_queue) & (CFG.NQUEUES - 1)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_drop_r.vld  <= 1'b0;
      evt_qdrop_r.vld <= 1'b0;
      credit_r        <= 1'b0;
      irq_ex_r        <= 1'b0;
    end else begin
      evt_drop_r.vld  <= go && drop;
      evt_qdrop_r.vld <= go && qdrop;
      credit_r        <= go;
      irq_ex_r        <= go && (reason == DROP_BUF_EXHAUSTED);
    end
  end

  always_ff @(posedge i_clk) begin
    if (go) begin
      evt_drop_r.idx    <= 8'(reason);
      evt_drop_r.bytes  <= i_rec.info.len;
      evt_qdrop_r.idx   <= 8'(qid);
      evt_qdrop_r.bytes <= i_rec.info.len;
    end
  end

  // Packet-trace record (combinational; ita_bm delays it to the enqueue stage's decision
  // slot of the same frame): a drop here ends the frame's trace.
  always_comb begin : p_trc
    trc_bm_t rec;
    rec.admitted    = !drop;
    rec.mcast       = !drop;
    rec.drop_reason = reason;
    rec.qid         = '0;
    rec.head        = i_rec.head;
    rec.ncells      = i_rec.ncells;
    o_trc.vld       = go && desc.trace && (drop || is_mc);
    o_trc.id        = desc.trace_id;
    o_trc.last      = drop;
    o_trc.data      = TRC_DATA_W'(rec);
  end

  assign o_evt_drop      = evt_drop_r;
  assign o_evt_qdrop     = evt_qdrop_r;
  assign o_res_credit    = credit_r;
  assign o_irq_exhausted = irq_ex_r;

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
  a_action :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      go |-> (desc.action == ACT_FORWARD) || (desc.action == ACT_DROP) ||
      (desc.action == ACT_GROUP))
  else $error("ita_bm_admit: descriptor action %0d is not defined", desc.action);
  a_drop_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      go && (desc.action == ACT_DROP) |-> (desc.drop_reason != DROP_NONE))
  else $error("ita_bm_admit: drop descriptor without a drop reason");
  a_group_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      go && !drop && (desc.action == ACT_GROUP) |-> (desc.rep_len != '0))
  else $error("ita_bm_admit: group descriptor with an empty replication list");
  a_dest_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      go && !drop && !is_mc |-> (32'(desc.dst_port) <= CFG.NPORTS) &&
      (32'(desc.dst_queue) < CFG.NQUEUES))
  else $error("ita_bm_admit: destination queue out of range");
  a_pass_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) go && !drop |-> (i_rec.ncells != '0))
  else $error("ita_bm_admit: frame without cells passed on");
  a_take_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_u_take |-> u_vld)
  else $error("ita_bm_admit: unicast request taken while not valid");

endmodule : ita_bm_admit
