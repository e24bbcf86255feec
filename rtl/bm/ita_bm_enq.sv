// ita_bm_enq: enqueue stage of the buffer manager: one request per cycle from the join
// (unicast frames) or the replicator (copies), admission by dynamic threshold, reserve and port
// limit, and the enqueue to the queue manager.
//
// Function: a round robin takes the join's unicast request or the replicator's copy request
// (the one not taken last goes first when both wait). Stage 1 selects the queue's occupancy,
// reserve and alpha and the port's occupancy and limit and forms the threshold (a shift of
// the shared free cells, no divide); stage 2 decides:
//   admitted = (occ + n <= reserve or occ < alpha x shared free) and port within its limit;
//   admitted with a free packet descriptor: enqueue; else DROP_ADMISSION / DROP_NO_DESCRIPTOR.
// QM counts an enqueue in i_q_cells / i_port_cells from the cycle after it; the two enqueues
// it does not count yet (the one in o_enq in stage 1's cycle, and the one in o_enq in stage
// 2's cycle) are added here, so every decision sees every earlier admitted request. A dropped
// unicast frame goes to the walk queue and is counted; a copy's outcome goes back to the
// replicator (o_m_res). The copies enqueued for a multicast frame are counted and posted
// with the frame's last request as its final (reference count).
// Latency: request taken in cycle g (stage 1 in g+1, stage 2 decides in g+2); o_enq, o_m_res
// and the drop events in g+3 (registered); the walk-queue push and the final push in g+2
// (combinational on stage 2).
// Handshakes: i_u.vld/o_u_take, i_m.vld/o_m_rdy (o_m_rdy combinational); o_enq without ready.
module ita_bm_enq
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_bm_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    // Unicast request of the join
    input  enq_req_t                                  i_u,
    output logic                                      o_u_take,
    // Copy requests of the replicator and their results
    input  mc_copy_req_t                              i_m,
    output logic                                      o_m_rdy,
    output mc_copy_res_t                              o_m_res,
    // Admission state and configuration
    input  pd_cnt_t                                   i_pd_free,
    input  adm_cells_t   [total_queues(CFG)-1:0]      i_q_cells,
    input  adm_cells_t   [   all_ports(CFG)-1:0]      i_port_cells,
    input  cell_cnt_t                                 i_free_cells,
    input  logic         [total_queues(CFG)-1:0][3:0] i_alpha,
    input  cell_cnt_t    [total_queues(CFG)-1:0]      i_reserve,
    input  logic         [        BM_RSUM_W-1:0]      i_rsv_sum,
    input  cell_cnt_t    [   all_ports(CFG)-1:0]      i_plim,
    input  logic         [   all_ports(CFG)-1:0]      i_plim_en,
    output cell_cnt_t                                 o_shared_free,
    // Queue manager
    output enq_req_t                                  o_enq,
    // Walk queue (dropped unicast frames)
    output logic                                      o_wq_push,
    output bm_walk_t                                  o_wq,
    output logic         [                  1:0]      o_u_inflight,
    output logic                                      o_drop_block,
    // Finals of multicast frames
    input  logic         [   $clog2(BM_FIN_D):0]      i_fin_count,
    output logic                                      o_fin_push,
    output bm_fin_t                                   o_fin,
    // Packet-trace records of stage 2's decision (combinational): unicast frame (BM), copy
    // request (MCR)
    output trc_tap_t                                  o_trc_u,
    output trc_tap_t                                  o_trc_m,
    // Events (unicast frames)
    output cnt_evt_t                                  o_evt_drop,
    output cnt_evt_t                                  o_evt_qdrop,
    output logic                                      o_irq_no_pd
);

  localparam int unsigned TQ = total_queues(CFG);
  localparam int unsigned NPA = all_ports(CFG);
  localparam int unsigned QW = $clog2(CFG.NQUEUES);
  localparam int unsigned QIW = $clog2(TQ);
  localparam int unsigned PIW = $clog2(NPA);
  localparam int unsigned OW = $bits(adm_cells_t) + 1;  // occupancy plus forwarded enqueues
  localparam int unsigned TW = CELL_W + 4;  // shared free cells times 8

  if (!cfg_check(CFG) || (QIW > QID_W)) begin : g_cfg_error
    $error("ita_bm_enq: configuration not supported");
  end
  if (TW > OW) begin : g_width_error
    $error("ita_bm_enq: the threshold is wider than the occupancy it is compared with");
  end

  // A request in a stage.
  typedef struct packed {
    logic    vld;
    logic    is_m;   // a copy request of the replicator
    logic    none;   // no copy: the end of a multicast frame only
    logic    last;
    logic    empty;
    port_t   port;
    queue_t  qsel;
    qid_t    qid;
    qm_pkt_t pkt;
  } req_t;

  // Global queue id: port * NQUEUES + queue, NQUEUES a power of two.
  function automatic qid_t qid_of(port_t port, queue_t queue);
    return qid_t'((32'(port) << QW) | (32'(queue) & (CFG.NQUEUES - 1)));
  endfunction

  // ---------------------------------------------------------------------------------------
  // Round robin and stage 1
  // ---------------------------------------------------------------------------------------
  logic                           rr_m_r;  // the copy request goes first when both wait
  logic                           m_room;
  logic                           grant_u;
  logic                           grant_m;
  logic                           m_inflight;
  req_t                           nreq;
  req_t                           s1_r;
  req_t                           s2_r;
  enq_req_t                       enq_r;
  qid_t                           enq_qid_r;
  cell_cnt_t                      shared_r;

  // Stage 1 results, registered into stage 2
  logic         [         OW-1:0] occ_b;
  logic         [         OW-1:0] pocc_b;
  logic         [         TW-1:0] thr;
  logic                           dyn_off;
  logic                           dyn_on;
  logic         [       CELL_W:0] rn;
  logic                           rn_ok;
  logic         [       CELL_W:0] pl;
  logic                           pl_ok;
  logic                           same_q;
  logic                           same_p;
  logic         [            3:0] alpha;
  cell_cnt_t                      resv;
  cell_cnt_t                      plim;
  cell_cnt_t                      n1;
  logic         [         OW-1:0] occ_b_r;
  logic         [         OW-1:0] pocc_b_r;
  logic         [         TW-1:0] thr_r;
  logic                           dyn_off_r;
  logic                           dyn_on_r;
  logic         [       CELL_W:0] rn_r;
  logic                           rn_ok_r;
  logic         [       CELL_W:0] pl_r;
  logic                           pl_ok_r;
  logic                           pl_en_r;
  logic                           same_q_r;
  logic                           same_p_r;

  // Stage 2
  logic         [         OW-1:0] occ_e;
  logic         [         OW-1:0] pocc_e;
  logic                           rsv_ok;
  logic                           dyn_ok;
  logic                           port_ok;
  logic                           pd_ok;
  logic                           adm;
  logic                           enq;
  drop_reason_e                   reason;
  logic         [BM_COPIES_W-1:0] fcnt_r;
  mc_copy_res_t                   res_r;
  cnt_evt_t                       drop_r;
  cnt_evt_t                       qdrop_r;
  logic                           irq_pd_r;

  // A copy request is taken only with room for the finals in flight.
  assign m_inflight = (s1_r.vld && s1_r.is_m) || (s2_r.vld && s2_r.is_m);
  assign m_room = (32'(i_fin_count) + (m_inflight ? 32'd2 : 32'd0)) < BM_FIN_D;

  assign grant_u = i_u.vld && !(i_m.vld && m_room && rr_m_r);
  assign o_m_rdy = m_room && !(i_u.vld && !rr_m_r);
  assign grant_m = i_m.vld && o_m_rdy;
  assign o_u_take = grant_u;

  always_comb begin
    nreq = '0;
    if (grant_m) begin
      nreq.vld   = 1'b1;
      nreq.is_m  = 1'b1;
      nreq.none  = i_m.none;
      nreq.last  = i_m.last;
      nreq.empty = i_m.empty;
      nreq.port  = i_m.port;
      nreq.qsel  = i_m.queue;
      nreq.qid   = qid_of(i_m.port, i_m.queue);
      nreq.pkt   = i_m.pkt;
    end else if (grant_u) begin
      nreq.vld  = 1'b1;
      nreq.port = i_u.port;
      nreq.qsel = i_u.queue;
      nreq.qid  = qid_of(i_u.port, i_u.queue);
      nreq.pkt  = i_u.pkt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_m_r   <= 1'b0;
      s1_r.vld <= 1'b0;
      s2_r.vld <= 1'b0;
      shared_r <= '0;
    end else begin
      if (i_u.vld && i_m.vld && m_room) begin
        rr_m_r <= grant_u;
      end
      s1_r.vld <= nreq.vld;
      s2_r.vld <= s1_r.vld;
      // Shared free cells: the buffer less every reserve.
      shared_r <= (BM_RSUM_W'(i_free_cells) > i_rsv_sum) ?
          cell_cnt_t'(BM_RSUM_W'(i_free_cells) - i_rsv_sum) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (nreq.vld) begin
      s1_r.is_m  <= nreq.is_m;
      s1_r.none  <= nreq.none;
      s1_r.last  <= nreq.last;
      s1_r.empty <= nreq.empty;
      s1_r.port  <= nreq.port;
      s1_r.qsel  <= nreq.qsel;
      s1_r.qid   <= nreq.qid;
      s1_r.pkt   <= nreq.pkt;
    end
    if (s1_r.vld) begin
      s2_r.is_m  <= s1_r.is_m;
      s2_r.none  <= s1_r.none;
      s2_r.last  <= s1_r.last;
      s2_r.empty <= s1_r.empty;
      s2_r.port  <= s1_r.port;
      s2_r.qsel  <= s1_r.qsel;
      s2_r.qid   <= s1_r.qid;
      s2_r.pkt   <= s1_r.pkt;
    end
  end

  assign o_shared_free = shared_r;

  // ---------------------------------------------------------------------------------------
  // Stage 1: occupancy with the enqueue QM does not count yet, threshold, reserve, limit
  // ---------------------------------------------------------------------------------------
  assign alpha = i_alpha[s1_r.qid[QIW-1:0]];
  assign resv = i_reserve[s1_r.qid[QIW-1:0]];
  assign plim = i_plim[s1_r.port[PIW-1:0]];
  assign n1 = cell_cnt_t'(s1_r.pkt.ncells);

  assign occ_b = OW'(i_q_cells[s1_r.qid[QIW-1:0]]) +
      ((enq_r.vld && (enq_qid_r == s1_r.qid)) ? OW'(enq_r.pkt.ncells) : '0);
  assign pocc_b = OW'(i_port_cells[s1_r.port[PIW-1:0]]) +
      ((enq_r.vld && (enq_r.port == s1_r.port)) ? OW'(enq_r.pkt.ncells) : '0);

  // alpha x shared free cells: a right shift for 1/64 .. 1/2, a left shift for 2 .. 8.
  always_comb begin
    thr     = '0;
    dyn_off = (alpha == BM_ALPHA_OFF);
    dyn_on  = (alpha != BM_ALPHA_OFF) && (alpha <= BM_ALPHA_MAX);
    if (alpha >= BM_ALPHA_ONE) begin
      thr = TW'(shared_r) << (alpha - BM_ALPHA_ONE);
    end else begin
      thr = TW'(shared_r) >> (BM_ALPHA_ONE - alpha);
    end
  end

  assign rn_ok  = (resv >= n1);
  assign rn     = resv - n1;
  assign pl_ok  = (plim >= n1);
  assign pl     = plim - n1;
  // Compared with the request now in stage 2, whose enqueue QM will not count in time.
  assign same_q = s2_r.vld && (s2_r.qid == s1_r.qid);
  assign same_p = s2_r.vld && (s2_r.port == s1_r.port);

  always_ff @(posedge i_clk) begin
    if (s1_r.vld) begin
      occ_b_r   <= occ_b;
      pocc_b_r  <= pocc_b;
      thr_r     <= thr;
      dyn_off_r <= dyn_off;
      dyn_on_r  <= dyn_on;
      rn_r      <= rn;
      rn_ok_r   <= rn_ok;
      pl_r      <= pl;
      pl_ok_r   <= pl_ok;
      pl_en_r   <= i_plim_en[s1_r.port[PIW-1:0]];
      same_q_r  <= same_q;
      same_p_r  <= same_p;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 2: decision
  // ---------------------------------------------------------------------------------------
  assign occ_e = occ_b_r + ((same_q_r && enq_r.vld) ? OW'(enq_r.pkt.ncells) : '0);
  assign pocc_e = pocc_b_r + ((same_p_r && enq_r.vld) ? OW'(enq_r.pkt.ncells) : '0);

  // QM gives each occupancy saturated at qm_adm_sat (above every reserve, port limit and
  // threshold; a_thr_range): a saturated one, plus the cells forwarded here, fails each test
  // below as the exact one does, and a smaller one is exact. OW bits hold it plus two frames.
  // Reserve less the frame's cells: at most 32,767, below the saturation.
  assign rsv_ok = rn_ok_r && (occ_e <= OW'(rn_r));
  // Threshold: at most 8 x the buffer's cells, below the saturation; compared in OW bits.
  assign dyn_ok = dyn_off_r || (dyn_on_r && (occ_e < OW'(thr_r)));
  // Port limit less the frame's cells: at most 32,767, below the saturation.
  assign port_ok = !pl_en_r || (pl_ok_r && (pocc_e <= OW'(pl_r)));
  // The enqueue in o_enq is not yet in QM's free count.
  assign pd_ok = (i_pd_free > pd_cnt_t'(enq_r.vld));
  assign adm = (rsv_ok || dyn_ok) && port_ok;
  assign enq = s2_r.vld && !s2_r.none && adm && pd_ok;

  always_comb begin
    reason = DROP_NONE;
    if (s2_r.none) begin
      reason = s2_r.empty ? DROP_EMPTY_GROUP : DROP_NONE;
    end else if (!adm) begin
      reason = DROP_ADMISSION;
    end else if (!pd_ok) begin
      reason = DROP_NO_DESCRIPTOR;
    end
  end

  // A dropped unicast frame returns its cells; a dropped copy leaves them to the others.
  assign o_wq_push = s2_r.vld && !s2_r.is_m && !enq;
  always_comb begin
    o_wq        = '0;
    o_wq.head   = s2_r.pkt.head;
    o_wq.ncells = s2_r.pkt.ncells;
  end
  assign o_drop_block = s2_r.vld && !s2_r.is_m;
  assign o_u_inflight = {1'b0, s1_r.vld && !s1_r.is_m} + {1'b0, s2_r.vld && !s2_r.is_m};

  // The frame's final: copies enqueued, posted with its last request.
  assign o_fin_push   = s2_r.vld && s2_r.is_m && s2_r.last;
  always_comb begin
    o_fin        = '0;
    o_fin.head   = s2_r.pkt.head;
    o_fin.ncells = s2_r.pkt.ncells;
    o_fin.copies = fcnt_r + BM_COPIES_W'(enq);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fcnt_r      <= '0;
      enq_r.vld   <= 1'b0;
      res_r.vld   <= 1'b0;
      drop_r.vld  <= 1'b0;
      qdrop_r.vld <= 1'b0;
      irq_pd_r    <= 1'b0;
    end else begin
      if (s2_r.vld && s2_r.is_m) begin
        fcnt_r <= s2_r.last ? '0 : fcnt_r + BM_COPIES_W'(enq);
      end
      enq_r.vld   <= enq;
      res_r.vld   <= s2_r.vld && s2_r.is_m;
      drop_r.vld  <= s2_r.vld && !s2_r.is_m && !enq;
      qdrop_r.vld <= s2_r.vld && !s2_r.is_m && !enq;
      irq_pd_r    <= s2_r.vld && !s2_r.none && adm && !pd_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_r.vld) begin
      enq_r.port    <= s2_r.port;
      enq_r.queue   <= s2_r.qsel;
      enq_r.pkt     <= s2_r.pkt;
      enq_qid_r     <= s2_r.qid;
      res_r.enq     <= enq;
      res_r.drop    <= s2_r.none ? s2_r.empty : !enq;
      res_r.reason  <= reason;
      res_r.qid     <= s2_r.qid;
      res_r.bytes   <= s2_r.pkt.len;
      drop_r.idx    <= CNT_IDX_W'(reason);
      drop_r.bytes  <= s2_r.pkt.len;
      qdrop_r.idx   <= CNT_IDX_W'(s2_r.qid);
      qdrop_r.bytes <= s2_r.pkt.len;
    end
  end

  // Packet-trace records of a traced frame or copy: the unicast frame's admission (its
  // trace ends if dropped), each copy's outcome, and the frame without any copy (a none
  // request with empty; a none request without it makes no record).
  always_comb begin : p_trc
    trc_bm_t  rec_u;
    trc_mcr_t rec_m;
    rec_u.admitted    = enq;
    rec_u.mcast       = 1'b0;
    rec_u.drop_reason = reason;
    rec_u.qid         = s2_r.qid;
    rec_u.head        = s2_r.pkt.head;
    rec_u.ncells      = s2_r.pkt.ncells;
    rec_m             = '0;
    rec_m.enq         = enq;
    rec_m.drop_reason = reason;
    if (!s2_r.none) begin
      rec_m.port        = s2_r.port;
      rec_m.queue       = s2_r.qsel;
      rec_m.vlan_op     = s2_r.pkt.rw.vlan_op;
      rec_m.vlan_vid    = s2_r.pkt.rw.vlan_vid;
      rec_m.trap_reason = s2_r.pkt.trap_reason;
    end
    o_trc_u.vld  = s2_r.vld && !s2_r.is_m && s2_r.pkt.trace;
    o_trc_u.id   = s2_r.pkt.trace_id;
    o_trc_u.last = !enq;
    o_trc_u.data = TRC_DATA_W'(rec_u);
    o_trc_m.vld  = s2_r.vld && s2_r.is_m && s2_r.pkt.trace && (!s2_r.none || s2_r.empty);
    o_trc_m.id   = s2_r.pkt.trace_id;
    o_trc_m.last = !enq;
    o_trc_m.data = TRC_DATA_W'(rec_m);
  end

  assign o_enq       = enq_r;
  assign o_m_res     = res_r;
  assign o_evt_drop  = drop_r;
  assign o_evt_qdrop = qdrop_r;
  assign o_irq_no_pd = irq_pd_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(grant_u && grant_m))
  else $error("ita_bm_enq: both requests granted in one cycle");
  a_grant_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_u.vld && !grant_u |-> grant_m)
  else $error("ita_bm_enq: unicast request refused with no copy request taken");
  a_copy_mcast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_m && !i_m.none |-> i_m.pkt.mcast)
  else $error("ita_bm_enq: copy request without the multicast flag");
  a_unicast_plain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_u |-> !i_u.pkt.mcast)
  else $error("ita_bm_enq: unicast request with the multicast flag");
  a_dest_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      nreq.vld && !nreq.none |-> (32'(nreq.port) <= CFG.NPORTS) &&
      (32'(nreq.qsel) < CFG.NQUEUES))
  else $error("ita_bm_enq: request for a queue out of range");
  a_enq_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) enq |-> (s2_r.pkt.ncells != '0))
  else $error("ita_bm_enq: enqueue of a frame without cells");
  // The threshold stays within 8 x the buffer's cells, below the occupancy's saturation.
  a_thr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_r.vld && dyn_on |-> (32'(thr) <= (CFG.NCELLS << 32'(BM_ALPHA_MAX - BM_ALPHA_ONE))))
  else $error("ita_bm_enq: threshold %0d above 8 x the buffer's cells", thr);
  a_pd_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_enq.vld |-> (i_pd_free != '0))
  else $error("ita_bm_enq: enqueue issued with no free descriptor");
  a_res_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_m |-> ##BM_MC_RES_LAT o_m_res.vld)
  else $error("ita_bm_enq: copy result not at the fixed latency");
  a_fin_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fin_push |-> (32'(i_fin_count) < BM_FIN_D))
  else $error("ita_bm_enq: final posted into a full final FIFO");
  a_copies_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fin_push |-> (32'(o_fin.copies) <= CFG.REP_ENTRIES + 2))
  else $error("ita_bm_enq: more copies enqueued for a frame than it has candidates");

endmodule : ita_bm_enq
