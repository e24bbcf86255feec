// ita_qm: queue manager of Itasca-ESW (specification, chapter "Queue manager").
//
// Function: a pool of CFG.NPDS packet descriptors with a free list; per queue (every queue of
// every port, CPU port included) a linked list of descriptors with head, tail and depth in
// packets and cells. One enqueue (from BM) and one dequeue (from SCH) per cycle, forwarded
// when both hit one queue, an empty queue included (the dequeue takes the packet being
// enqueued). Each descriptor gets the enqueue timestamp i_ts. Exports the cells per queue and
// per port (admission, watermarks). Serves TBL_QM_QUEUE and TBL_QM_PD on the table-access bus;
// a TBL_QM_PD read that waited TA_CLAIM_WAIT cycles raises o_deq_hold once (the scheduler
// leaves out the next cycle's dequeue).
// Latency: dequeue request (i_deq.vld) to o_deq_rsp QM_DEQ_LAT = 2 cycles; an enqueue in
// cycle c shows in o_q_pkts, o_q_cells, o_port_cells and o_pd_free in cycle c+1 and can be
// dequeued in cycle c; a dequeue's cells leave o_q_cells in cycle c+2;
// o_evt_enq one cycle after the enqueue, o_evt_deq with the dequeue response. Init sweep:
// CFG.NPDS + 1 cycles after reset to o_init_done.
// Handshakes: i_enq and i_deq without ready, one each per cycle. An enqueue only while
// o_pd_free is not zero (counting the enqueues of the cycle before); a dequeue only for a
// queue that holds a packet not yet requested (o_q_pkts, or the packet enqueued in the same
// cycle). Both asserted.
module ita_qm
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_qm_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    // Timestamp (core cycles)
    input  ts_t                               i_ts,
    // Enqueue from the buffer manager
    input  enq_req_t                          i_enq,
    output pd_cnt_t                           o_pd_free,
    // Dequeue from the scheduler, response to the editor
    input  deq_req_t                          i_deq,
    output deq_rsp_t                          o_deq_rsp,
    // Queue status to the scheduler: packets enqueued and not yet requested
    output pd_cnt_t   [total_queues(CFG)-1:0] o_q_pkts,
    // Occupancy in cells per queue and per port (admission, watermarks)
    output cell_cnt_t [total_queues(CFG)-1:0] o_q_cells,
    output cell_cnt_t [   all_ports(CFG)-1:0] o_port_cells,
    // Dequeue hold to the scheduler: no dequeue request in the next cycle, please
    output logic                              o_deq_hold,
    // Events
    output cnt_evt_t                          o_evt_enq,
    output cnt_evt_t                          o_evt_deq,
    // Table access
    input  ta_req_t                           i_ta_req,
    output ta_rsp_t                           o_ta_rsp,
    // Init sweep done
    output logic                              o_init_done
);

  localparam int unsigned TQ = total_queues(CFG);
  localparam int unsigned PDW = pdp_w(CFG);
  localparam int unsigned QSW = qsel_w(CFG);
  localparam int unsigned PKTW = $bits(qm_pkt_t);

  if (!cfg_check(CFG) || (PDW > PD_W) || (CFG.NPDS < 4)) begin : g_cfg_error
    $error("ita_qm: configuration not supported");
  end

  typedef logic [PDW-1:0] pdp_t;

  // Global queue id: port * NQUEUES + queue, NQUEUES a power of two.
  function automatic qid_t qid_of(port_t port, queue_t queue);
    return qid_t'((32'(port) << QSW) | (32'(queue) & (CFG.NQUEUES - 1)));
  endfunction

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  logic                                       init_done;
  logic                                       init_done_r;

  // Free list
  logic                                       fl_head_vld;
  pdp_t                                       fl_head;
  logic                                       fl_pop;
  logic                                       fl_push;
  pdp_t                                       fl_push_data;
  logic         [                      PDW:0] fl_count;

  // Enqueue and dequeue of this cycle
  qid_t                                       qe;
  qid_t                                       qd;
  pd_cnt_t                                    enq_n;
  pdp_t                                       enq_tail;
  pd_cnt_t                                    deq_n;
  pdp_t                                       deq_head;
  pdp_t                                       deq_nhead;
  logic                                       q_link_re;
  logic                                       bypass;
  logic                                       enq_store;
  qm_pkt_t                                    enq_pkt;

  // RAMs
  logic                                       ds_re;
  pdp_t                                       ds_raddr;
  qm_pkt_t                                    ds_rdata;
  logic                                       lk_re;
  pdp_t                                       lk_raddr;
  pdp_t                                       lk_rdata;

  // Dequeue pipeline, stage 1
  logic                                       d1_vld_r;
  logic                                       d1_bypass_r;
  port_t                                      d1_port_r;
  queue_t                                     d1_queue_r;
  qid_t                                       d1_q_r;
  pdp_t                                       d1_pd_r;
  qm_pkt_t                                    d1_pkt_r;
  qm_pkt_t                                    d1_pkt;
  deq_rsp_t                                   rsp_r;
  cnt_evt_t                                   evt_enq_r;
  cnt_evt_t                                   evt_deq_r;

  // Table access
  logic                                       ta_pend_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // The stored request's vld (the pending flag is kept apart), clr (no table here clears on
  // read) and wdata (both tables are read only) are not used.
  ta_req_t                                    ta_req_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                       ta_own;
  logic                                       ta_is_q;
  logic                                       ta_bad;
  logic                                       ta_serve;
  logic                                       ta_pd_rd;
  logic         [$clog2(TA_CLAIM_WAIT+1)-1:0] ta_wait_r;
  logic                                       ta_held_r;
  logic                                       deq_hold_r;
  qid_t                                       ta_q;
  logic                                       a1_vld_r;
  logic         [               TA_TAG_W-1:0] a1_tag_r;
  logic                                       a1_err_r;
  logic                                       a1_pd_r;
  qm_ta_queue_t                               a1_queue_r;
  qm_ta_queue_t                               ta_queue;
  ta_rsp_t                                    ta_rsp_r;
  qm_ta_pd_t                                  ta_pd;

  // ---------------------------------------------------------------------------------------
  // Descriptor free list
  // ---------------------------------------------------------------------------------------
  ita_ram_fifo #(
      .W   (PDW),
      .D   (CFG.NPDS),
      .FILL(1'b1)
  ) u_free_list (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (fl_push),
      .i_push_data(fl_push_data),
      .o_head_vld (fl_head_vld),
      .o_head     (fl_head),
      .i_pop      (fl_pop),
      .o_count    (fl_count),
      .o_init_done(init_done)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
    end else begin
      init_done_r <= init_done;
    end
  end
  assign o_init_done = init_done_r;
  assign o_pd_free = pd_cnt_t'(fl_count);

  // ---------------------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------------------
  assign qe = qid_of(i_enq.port, i_enq.queue);
  assign qd = qid_of(i_deq.port, i_deq.queue);

  ita_qm_queues #(
      .CFG(CFG)
  ) u_queues (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enq_go    (i_enq.vld),
      .i_enq_q     (qe),
      .i_enq_pd    (fl_head),
      .i_enq_ncells(i_enq.pkt.ncells),
      .o_enq_n     (enq_n),
      .o_enq_tail  (enq_tail),
      .i_deq_go    (i_deq.vld),
      .i_deq_q     (qd),
      .o_deq_n     (deq_n),
      .o_deq_head  (deq_head),
      .o_deq_nhead (deq_nhead),
      .o_link_re   (q_link_re),
      .i_link_rdata(lk_rdata),
      .i_dec_vld   (d1_vld_r),
      .i_dec_q     (d1_q_r),
      .i_dec_ncells(d1_pkt.ncells),
      .o_q_pkts    (o_q_pkts),
      .o_q_cells   (o_q_cells),
      .o_port_cells(o_port_cells),
      .i_ta_q      (ta_q),
      .o_ta_entry  (ta_queue)
  );

  // A dequeue of an empty queue that is enqueued in the same cycle takes the new packet
  // straight from the enqueue: no descriptor is used.
  assign bypass    = i_enq.vld && i_deq.vld && (qe == qd) && (deq_n == '0);
  assign enq_store = i_enq.vld && !bypass;
  assign fl_pop    = enq_store;

  always_comb begin
    enq_pkt        = i_enq.pkt;
    enq_pkt.ts_enq = i_ts;
  end

  // ---------------------------------------------------------------------------------------
  // Descriptor RAM and descriptor link RAM
  // Read ports: the dequeue (descriptor of the head, link of the new head), else a table
  // read of a descriptor (both RAMs). Write ports: the enqueue only.
  // ---------------------------------------------------------------------------------------
  assign ds_re    = (i_deq.vld && !bypass) || ta_pd_rd;
  assign ds_raddr = i_deq.vld ? deq_head : ta_req_r.index[PDW-1:0];
  assign lk_re    = q_link_re || ta_pd_rd;
  assign lk_raddr = q_link_re ? deq_nhead : ta_req_r.index[PDW-1:0];

  ita_ram_1r1w #(
      .W(PKTW),
      .D(CFG.NPDS)
  ) u_desc (
      .i_clk  (i_clk),
      .i_re   (ds_re),
      .i_raddr(ds_raddr),
      .o_rdata(ds_rdata),
      .i_we   (enq_store),
      .i_waddr(fl_head),
      .i_wdata(enq_pkt)
  );

  // The new descriptor follows the tail of a queue that holds packets.
  ita_ram_1r1w #(
      .W(PDW),
      .D(CFG.NPDS)
  ) u_link (
      .i_clk  (i_clk),
      .i_re   (lk_re),
      .i_raddr(lk_raddr),
      .o_rdata(lk_rdata),
      .i_we   (enq_store && (enq_n != '0)),
      .i_waddr(enq_tail),
      .i_wdata(fl_head)
  );

  // ---------------------------------------------------------------------------------------
  // Dequeue pipeline: stage 1 has the descriptor (RAM or bypass), then the output register.
  // The dequeued descriptor returns to the free list in stage 1, after its RAM read.
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d1_vld_r      <= 1'b0;
      rsp_r.vld     <= 1'b0;
      evt_enq_r.vld <= 1'b0;
      evt_deq_r.vld <= 1'b0;
    end else begin
      d1_vld_r      <= i_deq.vld;
      rsp_r.vld     <= d1_vld_r;
      evt_enq_r.vld <= i_enq.vld;
      evt_deq_r.vld <= d1_vld_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_deq.vld) begin
      d1_bypass_r <= bypass;
      d1_port_r   <= i_deq.port;
      d1_queue_r  <= i_deq.queue;
      d1_q_r      <= qd;
      d1_pd_r     <= deq_head;
    end
    if (bypass) begin
      d1_pkt_r <= enq_pkt;
    end
    if (d1_vld_r) begin
      rsp_r.port      <= d1_port_r;
      rsp_r.queue     <= d1_queue_r;
      rsp_r.pkt       <= d1_pkt;
      evt_deq_r.idx   <= CNT_IDX_W'(d1_q_r);
      evt_deq_r.bytes <= d1_pkt.len;
    end
    if (i_enq.vld) begin
      evt_enq_r.idx   <= CNT_IDX_W'(qe);
      evt_enq_r.bytes <= i_enq.pkt.len;
    end
  end

  assign d1_pkt = d1_bypass_r ? d1_pkt_r : ds_rdata;
  assign fl_push = d1_vld_r && !d1_bypass_r;
  assign fl_push_data = d1_pd_r;

  assign o_deq_rsp = rsp_r;
  assign o_evt_enq = evt_enq_r;
  assign o_evt_deq = evt_deq_r;

  // ---------------------------------------------------------------------------------------
  // Table access: TBL_QM_QUEUE from the queue flops, TBL_QM_PD from the RAMs in a cycle
  // without a dequeue. Both read only. Response two cycles after the access is served.
  // ---------------------------------------------------------------------------------------
  assign ta_own = i_ta_req.vld &&
      ((i_ta_req.table_id == TBL_QM_QUEUE) || (i_ta_req.table_id == TBL_QM_PD));
  assign ta_is_q = (ta_req_r.table_id == TBL_QM_QUEUE);
  assign ta_bad = ta_req_r.wr || (ta_is_q ? (32'(ta_req_r.index) >= TQ) :
      (32'(ta_req_r.index) >= CFG.NPDS));
  assign ta_q = (ta_is_q && !ta_bad) ? qid_t'(ta_req_r.index) : '0;
  assign ta_pd_rd = ta_pend_r && !ta_is_q && !ta_bad && !i_deq.vld;

  // A descriptor read that waited TA_CLAIM_WAIT cycles asks the scheduler for one cycle
  // without a dequeue (once per access).
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ta_wait_r  <= '0;
      ta_held_r  <= 1'b0;
      deq_hold_r <= 1'b0;
    end else begin
      deq_hold_r <= 1'b0;
      if (ta_own) begin
        ta_wait_r <= '0;
        ta_held_r <= 1'b0;
      end else if (ta_pend_r && !ta_serve) begin
        if (32'(ta_wait_r) < TA_CLAIM_WAIT) begin
          ta_wait_r <= ta_wait_r + 1'b1;
        end else if (!ta_held_r) begin
          ta_held_r  <= 1'b1;
          deq_hold_r <= 1'b1;
        end
      end
    end
  end
  assign o_deq_hold = deq_hold_r;
  assign ta_serve   = ta_pend_r && (ta_bad || ta_is_q || ta_pd_rd);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ta_pend_r <= 1'b0;
      a1_vld_r  <= 1'b0;
      ta_rsp_r  <= '0;
    end else begin
      if (ta_own) begin
        ta_pend_r <= 1'b1;
      end else if (ta_serve) begin
        ta_pend_r <= 1'b0;
      end
      a1_vld_r <= ta_serve;
      // The bus is the OR of every unit's response: all zero between responses.
      ta_rsp_r <= '0;
      if (a1_vld_r) begin
        ta_rsp_r.vld   <= 1'b1;
        ta_rsp_r.tag   <= a1_tag_r;
        ta_rsp_r.err   <= a1_err_r;
        ta_rsp_r.rdata <= a1_err_r ? '0 : (a1_pd_r ? TA_DATA_W'(ta_pd) : TA_DATA_W'(a1_queue_r));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ta_own) begin
      ta_req_r <= i_ta_req;
    end
    if (ta_serve) begin
      a1_tag_r   <= ta_req_r.tag;
      a1_err_r   <= ta_bad;
      a1_pd_r    <= !ta_is_q;
      a1_queue_r <= ta_queue;
    end
  end

  always_comb begin
    ta_pd          = '0;
    ta_pd.next     = pd_ptr_t'(lk_rdata);
    ta_pd.head     = ds_rdata.head;
    ta_pd.ncells   = ds_rdata.ncells;
    ta_pd.len      = ds_rdata.len;
    ta_pd.mcast    = ds_rdata.mcast;
    ta_pd.src_port = ds_rdata.src_port;
    ta_pd.ts_in    = ds_rdata.ts_in;
    ta_pd.ts_enq   = ds_rdata.ts_enq;
  end

  assign o_ta_rsp = ta_rsp_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  a_enq_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done_r |-> !i_enq.vld)
  else $error("ita_qm: enqueue before the init sweep finished");
  a_deq_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done_r |-> !i_deq.vld)
  else $error("ita_qm: dequeue before the init sweep finished");
  a_enq_no_pd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) enq_store |-> fl_head_vld)
  else $error("ita_qm: enqueue with no free packet descriptor");
  a_enq_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enq.vld |-> (32'(i_enq.port) <= CFG.NPORTS) && (32'(i_enq.queue) < CFG.NQUEUES))
  else $error("ita_qm: enqueue to port %0d queue %0d out of range", i_enq.port, i_enq.queue);
  a_deq_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_deq.vld |-> (32'(i_deq.port) <= CFG.NPORTS) && (32'(i_deq.queue) < CFG.NQUEUES))
  else $error("ita_qm: dequeue from port %0d queue %0d out of range", i_deq.port, i_deq.queue);
  a_enq_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_enq.vld |-> (i_enq.pkt.ncells != '0))
  else $error("ita_qm: enqueue of a packet without cells");
  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(fl_count) <= CFG.NPDS)
  else $error("ita_qm: free descriptor count above the pool size");
  a_deq_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_deq.vld |-> ##QM_DEQ_LAT o_deq_rsp.vld)
  else $error("ita_qm: dequeue response not at the fixed latency");
  a_ta_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ta_serve |-> ##2 o_ta_rsp.vld)
  else $error("ita_qm: table response not two cycles after the access");

  // Shadow state of every descriptor, for the assertions only: simulation keeps it,
  // synthesis has no use for it. A descriptor is allocated from its pop until its push.
`ifndef SYNTHESIS
  logic alloc_sh_r[CFG.NPDS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < CFG.NPDS; p++) begin
        alloc_sh_r[p] <= 1'b0;
      end
    end else begin
      if (fl_push) begin
        alloc_sh_r[fl_push_data] <= 1'b0;
      end
      if (fl_pop) begin
        alloc_sh_r[fl_head] <= 1'b1;
      end
    end
  end

  a_pd_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fl_pop |-> !alloc_sh_r[fl_head])
  else $error("ita_qm: descriptor %0d allocated twice", fl_head);
  a_pd_free_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fl_push |-> alloc_sh_r[fl_push_data])
  else $error("ita_qm: descriptor %0d freed twice", fl_push_data);
  a_deq_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_deq.vld && !bypass |-> alloc_sh_r[deq_head])
  else $error("ita_qm: dequeue of free descriptor %0d", deq_head);
`endif

endmodule : ita_qm
