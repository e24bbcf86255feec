// ita_qm: queue manager of Itasca-ESW (specification, chapter "Queue manager").
//
// Function: a pool of CFG.NPDS packet descriptors with a free list; per queue (every queue of
// every port, CPU port included) a linked list of descriptors with head, tail and depth in
// packets and cells; the head's packet in a head store (ita_qm_head), refilled from the
// banked one-port descriptor RAM (ita_qm_desc) off the dequeue path. One enqueue and one
// dequeue per cycle, forwarded when both hit one queue, an empty queue included. Each
// descriptor gets the enqueue timestamp i_ts. Exports cells per queue and per port (exact
// counts; outputs saturated at qm_adm_sat for the admission, per queue at 32,767 for the
// watermarks). Serves TBL_QM_QUEUE and TBL_QM_PD; o_deq_hold asks for a cycle without a
// dequeue (a waiting descriptor read, once per access; the write buffer at its threshold).
// Latency: dequeue request to o_deq_rsp QM_DEQ_LAT = 2 cycles; an enqueue in cycle c shows
// in o_q_pkts, the cell outputs and o_pd_free in c+1 and can be dequeued in c; a dequeue's
// cells leave the cell outputs in c+2; o_evt_enq in c+1, o_evt_deq with the response; table
// responses 2 (TBL_QM_QUEUE) or 3 (TBL_QM_PD) cycles after service. Init sweep: CFG.NPDS + 1
// cycles after reset to o_init_done.
// Handshakes: i_enq and i_deq without ready, one each per cycle. An enqueue only while
// o_pd_free is not zero; a dequeue only for a queue that holds a packet not yet requested
// (o_q_pkts, or the packet enqueued in the same cycle) and not in the cycle after o_deq_hold.
// All asserted.
module ita_qm
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_qm_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // Timestamp (core cycles)
    input  ts_t                                i_ts,
    // Enqueue from the buffer manager
    input  enq_req_t                           i_enq,
    output pd_cnt_t                            o_pd_free,
    // Dequeue from the scheduler, response to the editor
    input  deq_req_t                           i_deq,
    output deq_rsp_t                           o_deq_rsp,
    // Queue status to the scheduler: packets enqueued and not yet requested
    output pd_cnt_t    [total_queues(CFG)-1:0] o_q_pkts,
    // Occupancy in cells per queue and per port for the admission (saturated at qm_adm_sat),
    // per queue for the watermarks (saturated at 32,767)
    output adm_cells_t [total_queues(CFG)-1:0] o_q_cells,
    output adm_cells_t [   all_ports(CFG)-1:0] o_port_cells,
    output cell_cnt_t  [total_queues(CFG)-1:0] o_q_cells_wm,
    // Dequeue hold to the scheduler: no dequeue request in the next cycle, please
    output logic                               o_deq_hold,
    // Events
    output cnt_evt_t                           o_evt_enq,
    output cnt_evt_t                           o_evt_deq,
    // Table access
    input  ta_req_t                            i_ta_req,
    output ta_rsp_t                            o_ta_rsp,
    // Init sweep done
    output logic                               o_init_done
);

  localparam int unsigned TQ = total_queues(CFG);
  localparam int unsigned PDW = pdp_w(CFG);
  localparam int unsigned QSW = qsel_w(CFG);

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
  logic                                       enq_n0;
  logic                                       enq_n1;
  pdp_t                                       enq_tail;
  logic                                       deq_n0;
  logic                                       deq_ge2;
  pdp_t                                       deq_head;
  pdp_t                                       deq_nhead;
  logic                                       q_link_re;
  logic                                       bypass;
  logic                                       enq_store;
  logic                                       enq_head;
  logic                                       rf_go;
  qm_pkt_t                                    enq_pkt;

  // Enqueue stage (the cycle after the enqueue): the stored descriptor
  logic                                       e_vld_r;
  logic                                       e_head_r;
  qid_t                                       e_q_r;
  pdp_t                                       e_pd_r;
  qm_pkt_t                                    e_pkt_r;

  // Descriptor RAM and link RAM
  logic                                       ds_re;
  pdp_t                                       ds_raddr;
  qm_pkt_t                                    ds_rdata;
  logic                                       wb_busy;
  logic                                       lk_re;
  pdp_t                                       lk_raddr;
  pdp_t                                       lk_rdata;
  pdp_t                                       lk_data;
  logic                                       lw_vld_r;
  pdp_t                                       lw_addr_r;
  pdp_t                                       lw_data_r;
  logic                                       lk_fwd_r;
  pdp_t                                       lk_fwd_data_r;

  // Dequeue pipeline: stage 1 (the cycle after the request), then the output register
  logic                                       d1_vld_r;
  logic                                       d1_bypass_r;
  port_t                                      d1_port_r;
  queue_t                                     d1_queue_r;
  qid_t                                       d1_q_r;
  pdp_t                                       d1_pd_r;
  qm_pkt_t                                    d1_pkt;
  logic                                       dec_vld_r;
  qid_t                                       dec_q_r;
  logic         [                 CELL_W-1:0] dec_nc_r;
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
  logic                                       a2_vld_r;
  logic         [               TA_TAG_W-1:0] a1_tag_r;
  logic         [               TA_TAG_W-1:0] a2_tag_r;
  logic                                       a1_err_r;
  logic                                       a1_pd_r;
  qm_ta_queue_t                               a1_queue_r;
  pdp_t                                       a2_next_r;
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
      .o_enq_n0    (enq_n0),
      .o_enq_n1    (enq_n1),
      .o_enq_tail  (enq_tail),
      .i_deq_go    (i_deq.vld),
      .i_deq_q     (qd),
      .o_deq_n0    (deq_n0),
      .o_deq_ge2   (deq_ge2),
      .o_deq_head  (deq_head),
      .o_deq_nhead (deq_nhead),
      .o_link_re   (q_link_re),
      .i_link_rdata(lk_data),
      .i_dec_vld   (dec_vld_r),
      .i_dec_q     (dec_q_r),
      .i_dec_ncells(dec_nc_r),
      .o_q_pkts    (o_q_pkts),
      .o_q_cells   (o_q_cells),
      .o_port_cells(o_port_cells),
      .o_q_cells_wm(o_q_cells_wm),
      .i_ta_q      (ta_q),
      .o_ta_entry  (ta_queue)
  );

  // A dequeue of an empty queue that is enqueued in the same cycle takes the new packet
  // straight from the enqueue: no descriptor is used.
  assign bypass = i_enq.vld && i_deq.vld && (qe == qd) && deq_n0;
  assign enq_store = i_enq.vld && !bypass;
  assign fl_pop = enq_store;
  // The stored packet becomes its queue's head: the queue was empty, or its one packet is
  // dequeued in this cycle.
  assign enq_head = enq_store && (enq_n0 || (i_deq.vld && (qe == qd) && enq_n1));
  // A dequeue of a queue with two packets or more makes the descriptor after the head the
  // new head: its packet is read from the descriptor RAM (refill).
  assign rf_go = i_deq.vld && deq_ge2;

  always_comb begin
    enq_pkt        = i_enq.pkt;
    enq_pkt.ts_enq = i_ts;
  end

  // Enqueue stage: the stored descriptor, registered before it fans out to the descriptor
  // RAM's banks and the head store.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e_vld_r <= 1'b0;
    end else begin
      e_vld_r <= enq_store;
    end
  end

  always_ff @(posedge i_clk) begin
    if (enq_store) begin
      e_head_r <= enq_head;
      e_q_r    <= qe;
      e_pd_r   <= fl_head;
      e_pkt_r  <= enq_pkt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Descriptor RAM: written from the enqueue stage; read for a refill, else for a table read
  // of a descriptor (a cycle without a dequeue). Data two cycles after the read request.
  // ---------------------------------------------------------------------------------------
  assign ds_re    = rf_go || ta_pd_rd;
  assign ds_raddr = rf_go ? deq_nhead : ta_req_r.index[PDW-1:0];

  ita_qm_desc #(
      .CFG(CFG)
  ) u_desc (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_vld (e_vld_r),
      .i_wr_pd  (e_pd_r),
      .i_wr_pkt (e_pkt_r),
      .i_rd_vld (ds_re),
      .i_rd_pd  (ds_raddr),
      .o_rd_pkt (ds_rdata),
      .o_wb_busy(wb_busy)
  );

  // ---------------------------------------------------------------------------------------
  // Descriptor link RAM. Read: the dequeue (link of the new head, three or more packets),
  // else a table read. Write: the new descriptor after the tail of a queue that holds
  // packets, one cycle after the enqueue from registers; a read of the entry written in its
  // cycle takes the written value (forwarding register).
  // ---------------------------------------------------------------------------------------
  assign lk_re    = q_link_re || ta_pd_rd;
  assign lk_raddr = q_link_re ? deq_nhead : ta_req_r.index[PDW-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lw_vld_r <= 1'b0;
    end else begin
      lw_vld_r <= enq_store && !enq_n0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (enq_store) begin
      lw_addr_r <= enq_tail;
      lw_data_r <= fl_head;
    end
    if (lk_re) begin
      lk_fwd_r      <= lw_vld_r && (lw_addr_r == lk_raddr);
      lk_fwd_data_r <= lw_data_r;
    end
  end

  ita_ram_1r1w #(
      .W(PDW),
      .D(CFG.NPDS)
  ) u_link (
      .i_clk  (i_clk),
      .i_re   (lk_re),
      .i_raddr(lk_raddr),
      .o_rdata(lk_rdata),
      .i_we   (lw_vld_r),
      .i_waddr(lw_addr_r),
      .i_wdata(lw_data_r)
  );

  assign lk_data = lk_fwd_r ? lk_fwd_data_r : lk_rdata;

  // ---------------------------------------------------------------------------------------
  // Head store: the dequeued packet in stage 1, whatever place its queue's head was in
  // ---------------------------------------------------------------------------------------
  ita_qm_head #(
      .CFG(CFG)
  ) u_head (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_e_head  (e_vld_r && e_head_r),
      .i_e_q     (e_q_r),
      .i_e_pkt   (e_pkt_r),
      .i_deq_vld (i_deq.vld),
      .i_deq_q   (qd),
      .i_bypass  (bypass),
      .i_enq_pkt (enq_pkt),
      .i_rf_go   (rf_go),
      .i_land_pkt(ds_rdata),
      .o_d1_pkt  (d1_pkt)
  );

  // ---------------------------------------------------------------------------------------
  // Dequeue pipeline: stage 1 has the packet, then the output register. The dequeued
  // descriptor returns to the free list in stage 1; its cells leave the counts in the cycle
  // after (from a register).
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d1_vld_r      <= 1'b0;
      dec_vld_r     <= 1'b0;
      rsp_r.vld     <= 1'b0;
      evt_enq_r.vld <= 1'b0;
      evt_deq_r.vld <= 1'b0;
    end else begin
      d1_vld_r      <= i_deq.vld;
      dec_vld_r     <= d1_vld_r;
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
    if (d1_vld_r) begin
      dec_q_r         <= d1_q_r;
      dec_nc_r        <= d1_pkt.ncells;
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

  assign fl_push = d1_vld_r && !d1_bypass_r;
  assign fl_push_data = d1_pd_r;

  assign o_deq_rsp = rsp_r;
  assign o_evt_enq = evt_enq_r;
  assign o_evt_deq = evt_deq_r;

  // ---------------------------------------------------------------------------------------
  // Table access: TBL_QM_QUEUE from the queue flops, TBL_QM_PD from the RAMs in a cycle
  // without a dequeue and with the write buffer below its threshold. Both read only.
  // Response two cycles after a queue read or an error is served, three after a descriptor
  // read (the descriptor RAM's data comes two cycles after its read request).
  // ---------------------------------------------------------------------------------------
  assign ta_own = i_ta_req.vld &&
      ((i_ta_req.table_id == TBL_QM_QUEUE) || (i_ta_req.table_id == TBL_QM_PD));
  assign ta_is_q = (ta_req_r.table_id == TBL_QM_QUEUE);
  assign ta_bad = ta_req_r.wr || (ta_is_q ? (32'(ta_req_r.index) >= TQ) :
      (32'(ta_req_r.index) >= CFG.NPDS));
  assign ta_q = (ta_is_q && !ta_bad) ? qid_t'(ta_req_r.index) : '0;
  assign ta_pd_rd = ta_pend_r && !ta_is_q && !ta_bad && !i_deq.vld && !wb_busy;

  // A descriptor read that waited TA_CLAIM_WAIT cycles asks the scheduler for one cycle
  // without a dequeue (once per access); a write buffer at its threshold asks for cycles
  // without a dequeue until it drains below it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ta_wait_r  <= '0;
      ta_held_r  <= 1'b0;
      deq_hold_r <= 1'b0;
    end else begin
      deq_hold_r <= wb_busy;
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
      a2_vld_r  <= 1'b0;
      ta_rsp_r  <= '0;
    end else begin
      if (ta_own) begin
        ta_pend_r <= 1'b1;
      end else if (ta_serve) begin
        ta_pend_r <= 1'b0;
      end
      a1_vld_r <= ta_serve;
      a2_vld_r <= a1_vld_r && a1_pd_r && !a1_err_r;
      // The bus is the OR of every unit's response: all zero between responses.
      ta_rsp_r <= '0;
      if (a1_vld_r && !(a1_pd_r && !a1_err_r)) begin
        ta_rsp_r.vld   <= 1'b1;
        ta_rsp_r.tag   <= a1_tag_r;
        ta_rsp_r.err   <= a1_err_r;
        ta_rsp_r.rdata <= a1_err_r ? '0 : TA_DATA_W'(a1_queue_r);
      end else if (a2_vld_r) begin
        ta_rsp_r.vld   <= 1'b1;
        ta_rsp_r.tag   <= a2_tag_r;
        ta_rsp_r.err   <= 1'b0;
        ta_rsp_r.rdata <= TA_DATA_W'(ta_pd);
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
    // A descriptor read: the link RAM's data is there in stage 1, the descriptor RAM's in
    // stage 2.
    if (a1_vld_r) begin
      a2_tag_r  <= a1_tag_r;
      a2_next_r <= lk_data;
    end
  end

  always_comb begin
    ta_pd          = '0;
    ta_pd.next     = pd_ptr_t'(a2_next_r);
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ta_serve && !ta_pd_rd |-> ##2 o_ta_rsp.vld)
  else $error("ita_qm: table response not two cycles after the access");
  a_ta_pd_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ta_pd_rd |-> ##3 o_ta_rsp.vld)
  else $error("ita_qm: descriptor table response not three cycles after the access");
  a_wb_no_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(deq_hold_r) |-> !i_deq.vld)
  else $error("ita_qm: dequeue request in the cycle after a dequeue hold");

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
