// ita_mcr: multicast replicator of Itasca-ESW (specification, chapter "Multicast replicator").
//
// Function: takes the frames that need copies from the buffer manager's join (group, or a
// forwarded frame with mirror or copy to CPU) into a frame FIFO, in arrival order; walks each
// frame's candidates (replication-list entries or the unicast copy, then mirror, then CPU)
// one per cycle (ita_mcr_expand) and sends each copy to the buffer manager's enqueue stage,
// which admits and enqueues it by reference; counts the outcomes (mc_copy, mc_qdrop, mc_drop,
// IRQ_MCR_DROP). Holds the replication list (TBL_MCR_LIST) and shows its state
// (TBL_MCR_STATUS).
// Latency: frame taken to its first copy request 3 cycles; a result (i_res) to its events 1
// cycle. Init sweep: CFG.REP_ENTRIES + 1 cycles after reset to o_init_done.
// Handshakes: i_frm.vld/o_frm_rdy (o_frm_rdy a register: the FIFO has room), o_copy.vld/
// i_copy_rdy; i_res one per request taken, BM_MC_RES_LAT cycles after it, no ready. A table
// read of the list waits for a cycle without a candidate read and after TA_CLAIM_WAIT cycles
// stalls the candidate issue for one cycle.
module ita_mcr
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_mcr_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    // Frames from the buffer manager
    input  mc_frame_t    i_frm,
    output logic         o_frm_rdy,
    // Copy requests to the buffer manager's enqueue stage, and their results
    output mc_copy_req_t o_copy,
    input  logic         i_copy_rdy,
    input  mc_copy_res_t i_res,
    // Table access
    input  ta_req_t      i_ta_req,
    output ta_rsp_t      o_ta_rsp,
    // Events
    output cnt_evt_t     o_evt_copy,
    output cnt_evt_t     o_evt_qdrop,
    output cnt_evt_t     o_evt_drop,
    output logic         o_irq_drop,
    // Init sweep done
    output logic         o_init_done
);

  localparam int unsigned RIW = idx_w(CFG.REP_ENTRIES);
  localparam int unsigned FW = $bits(mc_frame_t);
  localparam int unsigned FCW = $clog2(MCR_FRM_D);
  localparam int unsigned RLAT = ita_bm_pkg::BM_MC_RES_LAT;

  if (!cfg_check(CFG) || (RLAT < 2)) begin : g_cfg_error
    $error("ita_mcr: configuration not supported");
  end

  // Table access: captured request, read-select fields of the serve cycle
  typedef struct packed {
    logic                  is_list;
    logic [TA_INDEX_W-1:0] index;
    logic [TA_DATA_W-1:0]  wdata;
  } ta_cap_t;

  typedef struct packed {
    logic           list;
    mcr_ta_status_t stat;
  } ta_s1_t;

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  // Init sweep
  logic                           sweep_r;
  logic           [      RIW-1:0] sw_idx_r;
  logic                           init_done_r;
  // Frame FIFO
  logic                           ff_wrdy;
  logic                           ff_vld;
  logic           [       FW-1:0] ff_data;
  mc_frame_t                      ff_head;
  logic                           ff_pop;
  logic           [        FCW:0] ff_count;
  // List RAM
  logic                           ex_re;
  logic           [      RIW-1:0] ex_raddr;
  logic                           l_re;
  logic           [      RIW-1:0] l_raddr;
  mcr_entry_t                     l_rdata;
  logic                           l_we;
  logic           [      RIW-1:0] l_waddr;
  mcr_entry_t                     l_wdata;
  logic                           ex_busy;
  // Table access
  logic                           ta_own;
  logic                           pend_r;
  logic                           req_wr;
  /* verilator lint_off UNUSEDSIGNAL */
  // The reserved bits of the write data are not used.
  ta_cap_t                        req_cap;
  ta_cap_t                        req_r;
  mcr_ta_entry_t                  wentry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           is_list;
  logic                           bad;
  logic                           urgent;
  logic                           serve;
  logic                           t_rd;
  logic                           t_wr;
  ta_s1_t                         s1_in;
  ta_s1_t                         a1;
  logic           [TA_DATA_W-1:0] a1_rdata;
  logic                           rsp_vld;
  logic           [ TA_TAG_W-1:0] rsp_tag;
  logic                           rsp_err;
  logic           [TA_DATA_W-1:0] rsp_rdata;
  mcr_ta_status_t                 status;
  // Counts
  logic           [         31:0] n_frames_r;
  logic           [         31:0] n_reqs_r;
  logic           [         31:0] n_empty_r;
  // Events
  cnt_evt_t                       evt_copy_r;
  cnt_evt_t                       evt_qdrop_r;
  cnt_evt_t                       evt_drop_r;
  logic                           irq_r;

  // ---------------------------------------------------------------------------------------
  // Init sweep: every list entry to zero, one per cycle
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r     <= 1'b1;
      sw_idx_r    <= '0;
      init_done_r <= 1'b0;
    end else if (sweep_r) begin
      sw_idx_r <= sw_idx_r + 1'b1;
      if (32'(sw_idx_r) == CFG.REP_ENTRIES - 1) begin
        sweep_r <= 1'b0;
      end
    end else begin
      // One cycle after the last entry's write, as the chapter's init sweep states.
      init_done_r <= 1'b1;
    end
  end
  assign o_init_done = init_done_r;

  // ---------------------------------------------------------------------------------------
  // Frame FIFO
  // ---------------------------------------------------------------------------------------
  ita_sync_fifo #(
      .W(FW),
      .D(MCR_FRM_D)
  ) u_frm_fifo (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_wvalid(i_frm.vld && o_frm_rdy),
      .o_wready(ff_wrdy),
      .i_wdata (i_frm),
      .o_rvalid(ff_vld),
      .i_rready(ff_pop),
      .o_rdata (ff_data),
      .o_count (ff_count)
  );
  assign ff_head   = mc_frame_t'(ff_data);
  assign o_frm_rdy = ff_wrdy && init_done_r;

  // ---------------------------------------------------------------------------------------
  // Candidate issue and copy building
  // ---------------------------------------------------------------------------------------
  ita_mcr_expand #(
      .CFG(CFG)
  ) u_expand (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_frm_vld   (ff_vld),
      .i_frm       (ff_head),
      .o_frm_pop   (ff_pop),
      .o_list_re   (ex_re),
      .o_list_raddr(ex_raddr),
      .i_list_rdata(l_rdata),
      .i_stall     (pend_r && is_list && !bad && !req_wr && urgent),
      .o_copy      (o_copy),
      .i_copy_rdy  (i_copy_rdy),
      .o_busy      (ex_busy)
  );

  // ---------------------------------------------------------------------------------------
  // List RAM: read by the candidate issue, else by a table read; written by the sweep and
  // table writes
  // ---------------------------------------------------------------------------------------
  assign l_re    = ex_re || t_rd;
  assign l_raddr = ex_re ? ex_raddr : req_r.index[RIW-1:0];
  assign l_we    = sweep_r || t_wr;
  assign l_waddr = sweep_r ? sw_idx_r : req_r.index[RIW-1:0];
  assign l_wdata = sweep_r ? mcr_entry_t'('0) : wentry.entry;

  ita_ram_1r1w #(
      .W(MCR_ENTRY_W),
      .D(CFG.REP_ENTRIES)
  ) u_list (
      .i_clk  (i_clk),
      .i_re   (l_re),
      .i_raddr(l_raddr),
      .o_rdata(l_rdata),
      .i_we   (l_we),
      .i_waddr(l_waddr),
      .i_wdata(l_wdata)
  );

  // ---------------------------------------------------------------------------------------
  // Table access
  // ---------------------------------------------------------------------------------------
  assign ta_own = i_ta_req.vld &&
      ((i_ta_req.table_id == TBL_MCR_LIST) || (i_ta_req.table_id == TBL_MCR_STATUS));
  assign req_cap = '{
          is_list: (i_ta_req.table_id == TBL_MCR_LIST),
          index: i_ta_req.index,
          wdata: i_ta_req.wdata
      };

  // Front end: capture, pending flag, claim from TA_CLAIM_WAIT cycles after the capture
  // (urgent), response two cycles after the access is served
  ita_ta_front #(
      .TGW  (TA_TAG_W),
      .FW   ($bits(ta_cap_t)),
      .SW   ($bits(ta_s1_t)),
      .RW   (TA_DATA_W),
      .CLAIM(ita_common_pkg::CLAIM_LEVEL),
      .WAIT (TA_CLAIM_WAIT)
  ) u_front (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_own         (ta_own),
      .i_tag         (i_ta_req.tag),
      .i_wr          (i_ta_req.wr),
      .i_fields      (req_cap),
      .i_direct      (1'b0),
      .i_direct_err  (1'b0),
      .i_direct_rdata('0),
      .o_pend        (pend_r),
      .o_wr          (req_wr),
      .o_fields      (req_r),
      .i_active      (1'b1),
      .i_serve       (serve),
      .i_err         (bad),
      .i_s1_fields   (s1_in),
      .o_s1_fields   (a1),
      .i_rdata       (a1_rdata),
      .o_claim       (urgent),
      /* verilator lint_off PINCONNECTEMPTY */
      // The wait count is the front end's own (no bound checked here).
      .o_wait        (),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_rsp_vld     (rsp_vld),
      .o_rsp_tag     (rsp_tag),
      .o_rsp_err     (rsp_err),
      .o_rsp_rdata   (rsp_rdata)
  );

  assign o_ta_rsp = '{vld: rsp_vld, tag: rsp_tag, err: rsp_err, rdata: rsp_rdata};

  // No table of the replicator clears on read.
  logic unused_clr;
  assign unused_clr = i_ta_req.clr;

  assign is_list = req_r.is_list;
  assign bad = is_list ? (32'(req_r.index) >= CFG.REP_ENTRIES) : ((req_r.index != '0) || req_wr);
  assign wentry = mcr_ta_entry_t'(req_r.wdata);
  // A write has the write port to itself after the sweep; a read takes a cycle without a
  // candidate read (after the claim time the candidate issue is stalled for it).
  assign t_wr = pend_r && is_list && !bad && req_wr && !sweep_r;
  assign t_rd = pend_r && is_list && !bad && !req_wr && !ex_re;
  assign serve = pend_r && (bad || !is_list || t_wr || t_rd);

  always_comb begin
    status                = '0;
    status.frames_waiting = 8'(ff_count);
    status.busy           = ex_busy;
    status.init_done      = init_done_r;
    status.frames         = n_frames_r;
    status.copy_reqs      = n_reqs_r;
    status.empty_frames   = n_empty_r;
  end

  // A write or an error answers zero data (the front end): a list read shows the RAM word.
  assign s1_in    = '{list: is_list, stat: status};
  assign a1_rdata = a1.list ? TA_DATA_W'(l_rdata) : TA_DATA_W'(a1.stat);

  // ---------------------------------------------------------------------------------------
  // Counts and events
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      n_frames_r <= '0;
      n_reqs_r   <= '0;
      n_empty_r  <= '0;
    end else begin
      if (i_frm.vld && o_frm_rdy) begin
        n_frames_r <= n_frames_r + 1'b1;
      end
      if (o_copy.vld && i_copy_rdy && !o_copy.none) begin
        n_reqs_r <= n_reqs_r + 1'b1;
      end
      if (o_copy.vld && i_copy_rdy && o_copy.empty) begin
        n_empty_r <= n_empty_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_copy_r.vld  <= 1'b0;
      evt_qdrop_r.vld <= 1'b0;
      evt_drop_r.vld  <= 1'b0;
      irq_r           <= 1'b0;
    end else begin
      evt_copy_r.vld  <= i_res.vld && i_res.enq;
      evt_qdrop_r.vld <= i_res.vld && i_res.drop && (i_res.reason != DROP_EMPTY_GROUP);
      evt_drop_r.vld  <= i_res.vld && i_res.drop;
      irq_r           <= i_res.vld && i_res.drop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_res.vld) begin
      evt_copy_r.idx    <= CNT_IDX_W'(i_res.qid);
      evt_copy_r.bytes  <= i_res.bytes;
      evt_qdrop_r.idx   <= CNT_IDX_W'(i_res.qid);
      evt_qdrop_r.bytes <= i_res.bytes;
      evt_drop_r.idx    <= CNT_IDX_W'(i_res.reason);
      evt_drop_r.bytes  <= i_res.bytes;
    end
  end

  assign o_evt_copy  = evt_copy_r;
  assign o_evt_qdrop = evt_qdrop_r;
  assign o_evt_drop  = evt_drop_r;
  assign o_irq_drop  = irq_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  // Requests taken, shifted to the cycle their result is due: none flag and empty flag.
  logic [RLAT-1:0] sh_vld_r;
  logic [RLAT-1:0] sh_none_r;
  logic [RLAT-1:0] sh_empty_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sh_vld_r <= '0;
    end else begin
      sh_vld_r <= {sh_vld_r[RLAT-2:0], o_copy.vld && i_copy_rdy};
    end
  end

  always_ff @(posedge i_clk) begin
    sh_none_r  <= {sh_none_r[RLAT-2:0], o_copy.none};
    sh_empty_r <= {sh_empty_r[RLAT-2:0], o_copy.empty};
  end

  a_res_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_res.vld == sh_vld_r[RLAT-1])
  else $error("ita_mcr: result without a request, or a request without its result");
  a_res_none :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_res.vld && sh_none_r[RLAT-1] |-> !i_res.enq && (i_res.drop == sh_empty_r[RLAT-1]))
  else $error("ita_mcr: result of a request without a copy shows an enqueue or a drop");
  a_res_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_res.vld && i_res.enq && i_res.drop))
  else $error("ita_mcr: result both enqueued and dropped");
  a_frm_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done_r |-> !ff_vld)
  else $error("ita_mcr: frame before the init sweep finished");
  a_ta_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) serve |-> ##2 o_ta_rsp.vld)
  else $error("ita_mcr: table response not two cycles after the access");

endmodule : ita_mcr
