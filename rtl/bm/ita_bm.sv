// ita_bm: buffer manager of Itasca-ESW (specification, chapter "Buffer manager").
//
// Function: joins the parser's words with the resolver's descriptors, realigns each frame to
// its first cell and writes its cells as the words arrive into two one-port banks with a free
// list each; at its end the frame is dropped (cells returned by the walker, reason counted),
// handed to the replicator (multicast) or enqueued through the enqueue stage, which decides
// admission for unicast frames and copies alike. Serves the editor's cell reads, freeing
// unicast cells as read and counting multicast references down (release at zero), and the
// table accesses TBL_BM_CELL, _LINK, _STATUS, _QADM, _PADM, _ADM.
// Latency: cell read request to o_rd_rsp/o_rd_data BM_RD_LAT = 3 cycles. Descriptor to o_enq
// 4 cycles when its frame is written; a copy request to o_enq and o_mc_res BM_MC_RES_LAT = 3.
// Init sweep: cells_per_bank + 1 cycles after reset to o_init_done.
// Handshakes: i_vld/o_rdy (registered ready); i_desc_vld without ready, at most DESC_CREDITS
// outstanding (o_res_credit returns one); i_rd_req one per cycle without ready; o_enq without
// ready; o_mc_frm/i_mc_frm_rdy and i_mc_copy/o_mc_copy_rdy valid/ready; i_evt_drop_ped held
// by PED while o_evt_drop_ped_busy. o_rd_hold (one-cycle pulse, at least BM_HOLD_GAP cycles
// apart) asks the editor for a cycle without a read.
module ita_bm
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_bm_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    // Words from the parser (core bus)
    input  logic                                 i_vld,
    output logic                                 o_rdy,
    input  logic         [       CFG.CORE_W-1:0] i_data,
    input  core_ctl_t                            i_ctl,
    // Descriptors from the resolver, credits to the parser
    input  logic                                 i_desc_vld,
    input  pkt_desc_t                            i_desc,
    output logic                                 o_res_credit,
    // Queue manager: enqueue, free descriptors, occupancy
    output enq_req_t                             o_enq,
    input  pd_cnt_t                              i_pd_free,
    input  adm_cells_t   [total_queues(CFG)-1:0] i_q_cells,
    input  adm_cells_t   [   all_ports(CFG)-1:0] i_port_cells,
    // Used cells of the buffer (watermarks)
    output cell_cnt_t                            o_buf_used,
    // Multicast replicator: frames, copy requests, results
    output mc_frame_t                            o_mc_frm,
    input  logic                                 i_mc_frm_rdy,
    input  mc_copy_req_t                         i_mc_copy,
    output logic                                 o_mc_copy_rdy,
    output mc_copy_res_t                         o_mc_res,
    // Cell reads from the editor
    input  cell_rd_req_t                         i_rd_req,
    output cell_rd_rsp_t                         o_rd_rsp,
    output logic         [       CFG.CORE_W-1:0] o_rd_data,
    output logic                                 o_rd_hold,
    // Table access
    input  ta_req_t                              i_ta_req,
    output ta_rsp_t                              o_ta_rsp,
    // Events: queue drops, pipeline drops (merged with the editor's)
    output cnt_evt_t                             o_evt_qdrop,
    output cnt_evt_t                             o_evt_drop_core,
    input  cnt_evt_t                             i_evt_drop_ped,
    output logic                                 o_evt_drop_ped_busy,
    // Interrupt event pulses
    output logic                                 o_irq_exhausted,
    output logic                                 o_irq_no_pd,
    // Capture tap: realigned cell words and joins (observability unit's capture buffer)
    output cap_tap_t                             o_cap_tap,
    output logic         [       CFG.CORE_W-1:0] o_cap_data,
    // Packet-trace taps: the decision on a traced frame (BM), each copy's outcome (MCR)
    output trc_tap_t                             o_trc_bm,
    output trc_tap_t                             o_trc_mcr,
    // Init sweep done
    output logic                                 o_init_done
);

  localparam int unsigned WPC = words_per_cell(CFG);
  localparam int unsigned DB = cells_per_bank(CFG);
  localparam int unsigned CPW = cptr_w(CFG);
  localparam int unsigned BIW = bidx_w(CFG);
  localparam int unsigned BAW = baddr_w(CFG);
  localparam int unsigned NSUB = nsub(CFG);
  localparam int unsigned SW = $clog2(NSUB);
  localparam int unsigned ROW_W = NSUB * BM_QUARTER_W;
  localparam int unsigned CTLW = $bits(core_ctl_t);
  localparam int unsigned DCW = $clog2(DESC_CREDITS);
  localparam int unsigned WQW = $clog2(BM_WALK_D);
  localparam int unsigned RQD = bm_rel_d(CFG);
  localparam int unsigned RQW = $clog2(RQD);
  localparam int unsigned NCW = fcell_w(CFG);
  localparam int unsigned TQ = total_queues(CFG);
  localparam int unsigned NPA = all_ports(CFG);

  localparam int unsigned SPW = subs_per_word(CFG);
  localparam bit CFG_VALID = cfg_check(CFG);
  // Four 128-bit RAMs per bank (one cell per address), the word's RAMs side by side.
  localparam bit CFG_OK = CFG_VALID && (NSUB == 4) && (WPC * SPW == NSUB) && (CPW <= CELL_W) &&
      (DB >= 4) && (NCW <= CELL_W);

  if (!CFG_OK) begin : g_cfg_error
    $error("ita_bm: configuration not supported");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  logic                                     init_done;
  logic                                     init_done_r;

  // Input slice
  logic                                     sk_vld;
  logic                                     sk_rdy;
  logic          [CFG.CORE_W+CTLW-1:0]      sk_data;
  core_ctl_t                                sk_ctl;
  logic          [     CFG.CORE_W-1:0]      sk_word;

  // Aligner to writer
  logic                                     cw_vld;
  logic                                     cw_take;
  logic          [     CFG.CORE_W-1:0]      cw_data;
  logic                                     cw_first;
  logic                                     cw_last;
  bm_finfo_t                                cw_info;

  // Free lists
  logic          [                1:0]      fl_head_vld;
  logic          [            BIW-1:0]      fl_head      [2];
  logic          [                1:0]      fl_pop;
  logic          [              BIW:0]      fl_count     [2];
  logic          [                1:0]      fl_done;
  logic                                     no_free;
  logic                                     pref_bank_r;

  // Writer: one whole cell per write
  logic                                     w_req;
  logic                                     w_go;
  logic                                     w_bank;
  logic          [            BAW-1:0]      w_addr;
  logic          [           NSUB-1:0]      w_sub;
  logic          [          ROW_W-1:0]      w_row;
  logic                                     wl_we;
  logic          [            CPW-1:0]      wl_waddr;
  logic          [            CPW-1:0]      wl_wdata;

  // Reads
  logic                                     n_bank;
  logic          [            BAW-1:0]      n_addr;
  logic          [           NSUB-1:0]      n_sub;
  logic                                     n_go;
  logic                                     q_vld;
  logic                                     q_bank;
  logic          [            BAW-1:0]      q_addr;
  logic          [           NSUB-1:0]      q_sub;
  logic          [                1:0]      rd_push;
  logic          [            BIW-1:0]      rd_push_idx;

  // Banks: the access of the cycle, and which of the bank's 128-bit RAMs take part (read by
  // the buffer manager's unit bench, which checks the bank rule on them)
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [                1:0]      bk_ce;
  logic          [                1:0]      bk_we;
  logic          [            BAW-1:0]      bk_addr      [2];
  logic          [           NSUB-1:0]      bk_sub       [2];
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [          ROW_W-1:0]      bk_rdata     [2];

  // Link RAM: read data
  logic          [            CPW-1:0]      lk_rdata;

  // Table access
  logic                                     t_req;
  logic                                     t_bank;
  logic                                     t_urgent;
  logic                                     t_we;
  logic          [            BAW-1:0]      t_addr;
  logic          [             SW-1:0]      t_sub;
  logic          [   BM_QUARTER_W-1:0]      t_wdata;
  logic                                     t_go;
  logic                                     tl_re;
  logic          [            CPW-1:0]      tl_raddr;
  logic                                     tl_we;
  logic          [            CPW-1:0]      tl_waddr;
  logic          [            CPW-1:0]      tl_wdata;
  logic                                     t_stall;
  logic                                     t_hold_cell;
  logic                                     t_hold_link;
  bm_ta_status_t                            status;

  // Frame records, descriptors, walk queue
  logic                                     rec_push;
  bm_rec_t                                  rec_in;
  logic                                     rec_vld;
  bm_rec_t                                  rec_head;
  logic                                     rec_pop;
  logic          [              DCW:0]      rec_count;
  logic                                     desc_vld;
  pkt_desc_t                                desc_head;
  logic                                     desc_pop;
  logic          [              DCW:0]      desc_count;
  logic          [              WQW:0]      wq_count;

  logic                                     wq_room;
  logic                                     adm_wq_push;
  bm_walk_t                                 adm_wq;
  logic                                     enq_wq_push;
  bm_walk_t                                 enq_wq;
  logic          [              RQW:0]      rq_count;

  // Walker
  logic          [                1:0]      wk_push;
  logic          [            BIW-1:0]      wk_push_idx;
  logic                                     wk_re;
  logic          [            CPW-1:0]      wk_raddr;
  logic                                     wk_busy;
  logic                                     wk_link_want;
  logic                                     wk_hold;

  // Join, enqueue stage, admission configuration, reference counts
  enq_req_t                                 u_req;
  logic                                     u_take;
  logic          [                1:0]      u_inflight;
  logic                                     drop_block;
  logic                                     handoff;
  logic          [ $clog2(BM_FIN_D):0]      fin_count;
  logic                                     fin_push;
  bm_fin_t                                  fin;
  logic                                     ref_hold;
  logic                                     ref_done;
  logic          [               15:0]      live;
  cell_cnt_t                                free_cells_r;
  cell_cnt_t                                shared_free;
  logic          [             TQ-1:0][3:0] alpha;
  cell_cnt_t     [             TQ-1:0]      reserve;
  logic          [      BM_RSUM_W-1:0]      rsv_sum;
  cell_cnt_t     [            NPA-1:0]      plim;
  logic          [            NPA-1:0]      plim_en;
  bm_ta_adm_t                               adm_state;
  ta_rsp_t                                  ta_rsp_buf;
  ta_rsp_t                                  ta_rsp_adm;

  // Read hold slots and turns
  logic                                     t_link_claim;
  logic                                     t_urgent_arb;
  logic                                     t_l_rd_free;
  logic                                     slot2;
  logic                                     slot3;
  logic                                     wk_first;
  logic                                     w_first;
  logic                                     w_claim_pend;
  logic                                     honoured;

  // Events
  cnt_evt_t                                 adm_drop;
  cnt_evt_t                                 adm_qdrop;
  // Packet-trace records of the join and of the enqueue stage (taps below)
  trc_tap_t                                 adm_trc;
  trc_tap_t                                 enq_trc_u;
  trc_tap_t                                 enq_trc_m;
  cnt_evt_t                                 enq_drop;
  cnt_evt_t                                 enq_qdrop;
  cnt_evt_t                                 bm_drop;

  // ---------------------------------------------------------------------------------------
  // Input slice and aligner
  // ---------------------------------------------------------------------------------------
  ita_skid_buf #(
      .W(CFG.CORE_W + CTLW)
  ) u_in_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_vld),
      .o_ready(o_rdy),
      .i_data ({i_ctl, i_data}),
      .o_valid(sk_vld),
      .i_ready(sk_rdy),
      .o_data (sk_data)
  );
  assign sk_ctl  = core_ctl_t'(sk_data[CFG.CORE_W+:CTLW]);
  assign sk_word = sk_data[CFG.CORE_W-1:0];

  ita_bm_align #(
      .CFG(CFG)
  ) u_align (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (init_done_r),
      .i_vld     (sk_vld),
      .o_rdy     (sk_rdy),
      .i_data    (sk_word),
      .i_ctl     (sk_ctl),
      .o_cw_vld  (cw_vld),
      .i_cw_take (cw_take),
      .o_cw_data (cw_data),
      .o_cw_first(cw_first),
      .o_cw_last (cw_last),
      .o_cw_info (cw_info)
  );

  // ---------------------------------------------------------------------------------------
  // Cell storage: banks, free lists, link RAM
  // ---------------------------------------------------------------------------------------
  ita_bm_store #(
      .CFG(CFG)
  ) u_store (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_fl_pop     (fl_pop),
      .o_fl_head_vld(fl_head_vld),
      .o_fl_head    (fl_head),
      .o_fl_count   (fl_count),
      .o_fl_done    (fl_done),
      .i_rd_push    (rd_push),
      .i_rd_push_idx(rd_push_idx),
      .i_wk_push    (wk_push),
      .i_wk_push_idx(wk_push_idx),
      .i_q_vld      (q_vld),
      .i_q_bank     (q_bank),
      .i_q_addr     (q_addr),
      .i_q_sub      (q_sub),
      .i_n_vld      (i_rd_req.vld && n_go),
      .i_n_bank     (n_bank),
      .i_n_addr     (n_addr),
      .i_n_sub      (n_sub),
      .i_w_go       (w_go),
      .i_w_bank     (w_bank),
      .i_w_addr     (w_addr),
      .i_w_sub      (w_sub),
      .i_w_row      (w_row),
      .i_t_go       (t_go),
      .i_t_bank     (t_bank),
      .i_t_we       (t_we),
      .i_t_addr     (t_addr),
      .i_t_sub      (t_sub),
      .i_t_wdata    (t_wdata),
      .o_bk_rdata   (bk_rdata),
      .o_bk_ce      (bk_ce),
      .o_bk_we      (bk_we),
      .o_bk_addr    (bk_addr),
      .o_bk_sub     (bk_sub),
      .i_rd_vld     (i_rd_req.vld),
      .i_rd_cell    (i_rd_req.cell_ptr[CPW-1:0]),
      .i_tl_re      (tl_re),
      .i_tl_raddr   (tl_raddr),
      .i_wk_re      (wk_re),
      .i_wk_raddr   (wk_raddr),
      .i_wl_we      (wl_we),
      .i_wl_waddr   (wl_waddr),
      .i_wl_wdata   (wl_wdata),
      .i_tl_we      (tl_we),
      .i_tl_waddr   (tl_waddr),
      .i_tl_wdata   (tl_wdata),
      .o_lk_rdata   (lk_rdata),
      .i_init_done  (init_done)
  );

  assign init_done = &fl_done && ref_done;
  assign no_free   = (fl_count[0] == '0) && (fl_count[1] == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r  <= 1'b0;
      pref_bank_r  <= 1'b0;
      free_cells_r <= '0;
    end else begin
      init_done_r  <= init_done;
      pref_bank_r  <= (fl_count[1] > fl_count[0]);
      free_cells_r <= cell_cnt_t'(fl_count[0]) + cell_cnt_t'(fl_count[1]);
    end
  end
  assign o_init_done = init_done_r;
  // Used cells: the free count is that of the previous cycle (watermarks only).
  assign o_buf_used  = cell_cnt_t'(CFG.NCELLS) - free_cells_r;

  // ---------------------------------------------------------------------------------------
  // Writer and bank arbiter
  // ---------------------------------------------------------------------------------------
  ita_bm_write #(
      .CFG(CFG)
  ) u_write (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cw_vld     (cw_vld),
      .i_cw_first   (cw_first),
      .i_cw_last    (cw_last),
      .i_cw_info    (cw_info),
      .i_cw_data    (cw_data),
      .o_cw_take    (cw_take),
      .i_fl_head_vld(fl_head_vld),
      .i_fl_head    (fl_head),
      .i_no_free    (no_free),
      .o_fl_pop     (fl_pop),
      .o_w_req      (w_req),
      .i_w_go       (w_go),
      .i_w_bank     (w_bank),
      .o_w_addr     (w_addr),
      .o_w_sub      (w_sub),
      .o_w_row      (w_row),
      .o_link_we    (wl_we),
      .o_link_waddr (wl_waddr),
      .o_link_wdata (wl_wdata),
      .i_stall      (t_stall),
      .i_rec_full   (32'(rec_count) >= DESC_CREDITS),
      .o_rec_push   (rec_push),
      .o_rec        (rec_in)
  );

  ita_bm_arb u_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_q_vld      (q_vld),
      .i_q_bank     (q_bank),
      .i_n_vld      (i_rd_req.vld),
      .i_n_bank     (n_bank),
      .i_w_req      (w_req),
      .i_fl_head_vld(fl_head_vld),
      .i_pref_bank  (pref_bank_r),
      .i_t_req      (t_req),
      .i_t_bank     (t_bank),
      .i_t_urgent   (t_urgent_arb),
      .o_n_go       (n_go),
      .o_w_go       (w_go),
      .o_w_bank     (w_bank),
      .o_t_go       (t_go)
  );

  // ---------------------------------------------------------------------------------------
  // Cell reads
  // ---------------------------------------------------------------------------------------
  ita_bm_rd #(
      .CFG(CFG)
  ) u_rd (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rd_req    (i_rd_req),
      .o_n_bank    (n_bank),
      .o_n_addr    (n_addr),
      .o_n_sub     (n_sub),
      .i_n_go      (n_go),
      .o_q_vld     (q_vld),
      .o_q_bank    (q_bank),
      .o_q_addr    (q_addr),
      .o_q_sub     (q_sub),
      .i_link_rdata(lk_rdata),
      .i_bank_rdata(bk_rdata),
      .o_free_push (rd_push),
      .o_free_idx  (rd_push_idx),
      .o_rd_rsp    (o_rd_rsp),
      .o_rd_data   (o_rd_data)
  );

  // ---------------------------------------------------------------------------------------
  // Frame records, descriptors, admission, walker
  // ---------------------------------------------------------------------------------------
  ita_ram_fifo #(
      .W($bits(bm_rec_t)),
      .D(DESC_CREDITS)
  ) u_rec_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (rec_push),
      .i_push_data(rec_in),
      .o_head_vld (rec_vld),
      .o_head     (rec_head),
      .i_pop      (rec_pop),
      .o_count    (rec_count),
      /* verilator lint_off PINCONNECTEMPTY */
      // A FIFO without the fill sweep is ready at once.
      .o_init_done()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  ita_ram_fifo #(
      .W($bits(pkt_desc_t)),
      .D(DESC_CREDITS)
  ) u_desc_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_desc_vld),
      .i_push_data(i_desc),
      .o_head_vld (desc_vld),
      .o_head     (desc_head),
      .i_pop      (desc_pop),
      .o_count    (desc_count),
      /* verilator lint_off PINCONNECTEMPTY */
      // A FIFO without the fill sweep is ready at once.
      .o_init_done()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Room in the walk queue for a dropped frame: the unicast requests in the enqueue stage may
  // still drop and push theirs.
  assign wq_room = (32'(wq_count) + 32'(u_inflight)) < BM_WALK_D;

  ita_bm_admit #(
      .CFG(CFG)
  ) u_admit (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rec_vld      (rec_vld),
      .i_rec          (rec_head),
      .o_rec_pop      (rec_pop),
      .i_desc_vld     (desc_vld),
      .i_desc         (desc_head),
      .o_desc_pop     (desc_pop),
      .o_res_credit   (o_res_credit),
      .o_u            (u_req),
      .i_u_take       (u_take),
      .o_mc_frm       (o_mc_frm),
      .i_mc_frm_rdy   (i_mc_frm_rdy),
      .i_wq_room      (wq_room),
      .o_wq_push      (adm_wq_push),
      .o_wq           (adm_wq),
      .i_drop_block   (drop_block),
      .i_m_take       (i_mc_copy.vld && o_mc_copy_rdy),
      .i_m_last       (i_mc_copy.last),
      .i_m_port       (i_mc_copy.pkt.src_port),
      .o_trc          (adm_trc),
      .o_evt_drop     (adm_drop),
      .o_evt_qdrop    (adm_qdrop),
      .o_irq_exhausted(o_irq_exhausted)
  );

  assign handoff = o_mc_frm.vld && i_mc_frm_rdy;

  // Capture tap: the cell words as the writer takes them and the join with its pair, wires
  // only (the capture buffer registers them).
  always_comb begin : p_cap_tap
    o_cap_tap           = '0;
    o_cap_tap.wvld      = cw_vld && cw_take;
    o_cap_tap.wfirst    = cw_first;
    o_cap_tap.joined    = rec_pop;
    o_cap_tap.desc      = desc_head;
    o_cap_tap.len       = rec_head.info.len;
    o_cap_tap.err       = rec_head.info.err;
    o_cap_tap.err_trunc = rec_head.info.err_trunc;
    o_cap_tap.exhausted = rec_head.exhausted;
  end
  assign o_cap_data = cw_data;

  ita_bm_enq #(
      .CFG(CFG)
  ) u_enq (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_u          (u_req),
      .o_u_take     (u_take),
      .i_m          (i_mc_copy),
      .o_m_rdy      (o_mc_copy_rdy),
      .o_m_res      (o_mc_res),
      .i_pd_free    (i_pd_free),
      .i_q_cells    (i_q_cells),
      .i_port_cells (i_port_cells),
      .i_free_cells (free_cells_r),
      .i_alpha      (alpha),
      .i_reserve    (reserve),
      .i_rsv_sum    (rsv_sum),
      .i_plim       (plim),
      .i_plim_en    (plim_en),
      .o_shared_free(shared_free),
      .o_enq        (o_enq),
      .o_wq_push    (enq_wq_push),
      .o_wq         (enq_wq),
      .o_u_inflight (u_inflight),
      .o_drop_block (drop_block),
      .i_fin_count  (fin_count),
      .o_fin_push   (fin_push),
      .o_fin        (fin),
      .o_trc_u      (enq_trc_u),
      .o_trc_m      (enq_trc_m),
      .o_evt_drop   (enq_drop),
      .o_evt_qdrop  (enq_qdrop),
      .o_irq_no_pd  (o_irq_no_pd)
  );

  // ---------------------------------------------------------------------------------------
  // Packet-trace taps. The join's record (a drop there, or the hand-over to the replicator)
  // is delayed two cycles into the slot in which the enqueue stage would decide the same
  // frame had it been unicast (a request taken in cycle g is decided in g + 2): the join takes
  // one frame per cycle, so the two records never meet. Both taps registered once
  // (ita_tap_reg).
  // ---------------------------------------------------------------------------------------
  localparam int unsigned TRW = $bits(trc_tap_t) - 1;  // a tap's record without its vld
  logic           adm_trc_d1_vld;
  logic           adm_trc_d2_vld;
  logic [TRW-1:0] adm_trc_d1;
  logic [TRW-1:0] adm_trc_d2;
  logic           trc_bm_vld;
  logic           trc_mcr_vld;
  logic [TRW-1:0] trc_bm;
  logic [TRW-1:0] trc_mcr;

  ita_tap_reg #(
      .W(TRW)
  ) u_adm_trc_d1 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_vld  (adm_trc.vld),
      .i_rec  (adm_trc[TRW-1:0]),
      .o_vld  (adm_trc_d1_vld),
      .o_rec  (adm_trc_d1)
  );

  ita_tap_reg #(
      .W(TRW)
  ) u_adm_trc_d2 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_vld  (adm_trc_d1_vld),
      .i_rec  (adm_trc_d1),
      .o_vld  (adm_trc_d2_vld),
      .o_rec  (adm_trc_d2)
  );

  // The enqueue stage's record first (the two never meet, asserted).
  ita_tap_reg #(
      .W(TRW),
      .N(2)
  ) u_trc_bm (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_vld  ({adm_trc_d2_vld, enq_trc_u.vld}),
      .i_rec  ({adm_trc_d2, enq_trc_u[TRW-1:0]}),
      .o_vld  (trc_bm_vld),
      .o_rec  (trc_bm)
  );

  ita_tap_reg #(
      .W(TRW)
  ) u_trc_mcr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_vld  (enq_trc_m.vld),
      .i_rec  (enq_trc_m[TRW-1:0]),
      .o_vld  (trc_mcr_vld),
      .o_rec  (trc_mcr)
  );

  assign o_trc_bm  = trc_tap_t'({trc_bm_vld, trc_bm});
  assign o_trc_mcr = trc_tap_t'({trc_mcr_vld, trc_mcr});

  // ---------------------------------------------------------------------------------------
  // Return of cells: walk queue, reference counts, release queue, walker
  // ---------------------------------------------------------------------------------------
  ita_bm_release #(
      .CFG(CFG)
  ) u_release (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_adm_wq_push (adm_wq_push),
      .i_adm_wq      (adm_wq),
      .i_enq_wq_push (enq_wq_push),
      .i_enq_wq      (enq_wq),
      .o_wq_count    (wq_count),
      .i_rd_req      (i_rd_req),
      .i_fin_push    (fin_push),
      .i_fin         (fin),
      .o_fin_count   (fin_count),
      .i_handoff     (handoff),
      .i_handoff_head(o_mc_frm.head),
      .o_live        (live),
      .o_rq_count    (rq_count),
      .o_ref_hold    (ref_hold),
      .o_ref_done    (ref_done),
      .i_rd_push     (rd_push),
      .o_wk_push     (wk_push),
      .o_wk_push_idx (wk_push_idx),
      .i_link_free   (!i_rd_req.vld && !tl_re),
      .o_wk_re       (wk_re),
      .o_wk_raddr    (wk_raddr),
      .i_link_rdata  (lk_rdata),
      .o_wk_link_want(wk_link_want),
      .o_wk_hold     (wk_hold),
      .i_honoured    (honoured),
      .o_wk_busy     (wk_busy)
  );

  // ---------------------------------------------------------------------------------------
  // Admission configuration and its tables
  // ---------------------------------------------------------------------------------------
  always_comb begin
    adm_state             = '0;
    adm_state.free_cells  = 16'(free_cells_r);
    adm_state.reserve_sum = (rsv_sum > BM_RSUM_W'(16'hffff)) ? 16'hffff : 16'(rsv_sum);
    adm_state.shared_free = 16'(shared_free);
    adm_state.live        = live;
    adm_state.rel_pending = 16'(rq_count);
    adm_state.fin_pending = 16'(fin_count);
  end

  ita_bm_adm_cfg #(
      .CFG(CFG)
  ) u_adm_cfg (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_ta_req (i_ta_req),
      .o_ta_rsp (ta_rsp_adm),
      .o_alpha  (alpha),
      .o_reserve(reserve),
      .o_rsv_sum(rsv_sum),
      .o_plim   (plim),
      .o_plim_en(plim_en),
      .i_adm    (adm_state)
  );

  // ---------------------------------------------------------------------------------------
  // Table access
  // ---------------------------------------------------------------------------------------
  always_comb begin
    status                = '0;
    status.free_bank0     = 16'(fl_count[0]);
    status.free_bank1     = 16'(fl_count[1]);
    status.frames_pending = 16'(rec_count);
    status.desc_pending   = 16'(desc_count);
    status.walk_pending   = 16'(wq_count) + 16'(rq_count) + 16'(wk_busy);
    status.init_done      = init_done_r;
  end

  ita_bm_ta #(
      .CFG(CFG)
  ) u_ta (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ta_req    (i_ta_req),
      .o_ta_rsp    (ta_rsp_buf),
      .o_t_req     (t_req),
      .o_t_bank    (t_bank),
      .o_t_urgent  (t_urgent),
      .o_t_we      (t_we),
      .o_t_addr    (t_addr),
      .o_t_sub     (t_sub),
      .o_t_wdata   (t_wdata),
      .i_t_go      (t_go),
      .i_bank_rdata(bk_rdata),
      .i_l_rd_free (t_l_rd_free),
      .o_l_re      (tl_re),
      .o_l_raddr   (tl_raddr),
      .i_link_rdata(lk_rdata),
      .i_l_wr_free (!wl_we),
      .o_l_we      (tl_we),
      .o_l_waddr   (tl_waddr),
      .o_l_wdata   (tl_wdata),
      .o_stall     (t_stall),
      .o_hold_cell (t_hold_cell),
      .o_hold_link (t_hold_link),
      .o_link_claim(t_link_claim),
      .i_status    (status)
  );

  // ---------------------------------------------------------------------------------------
  // Read hold: a claiming access that the cell reads keep from its slot asks the editor for
  // one cycle without a read
  // ---------------------------------------------------------------------------------------
  // Slot turns: in the cycle after a hold the walker's link step may go before a claiming
  // link table read, two cycles after it the held write before a claiming cell access.
  assign t_l_rd_free  = !i_rd_req.vld && !(slot2 && wk_first && wk_link_want);
  assign t_urgent_arb = t_urgent && !(slot3 && w_first && w_claim_pend);
  assign o_ta_rsp     = ta_rsp_buf | ta_rsp_adm;

  ita_bm_hold u_hold (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_hold_cell    (t_hold_cell),
      .i_hold_link    (t_hold_link),
      .i_ta_cell_claim(t_req && t_urgent),
      .i_ta_link_claim(t_link_claim),
      .i_w_req        (w_req),
      .i_w_go         (w_go),
      .i_t_go         (t_go),
      .i_wk_hold      (wk_hold),
      .i_wk_link_want (wk_link_want),
      .i_ref_hold     (ref_hold),
      .i_rd_vld       (i_rd_req.vld),
      .o_rd_hold      (o_rd_hold),
      .o_slot2        (slot2),
      .o_slot3        (slot3),
      .o_wk_first     (wk_first),
      .o_w_first      (w_first),
      .o_w_claim_pend (w_claim_pend),
      .o_honoured     (honoured)
  );

  // ---------------------------------------------------------------------------------------
  // Events: the buffer manager's drop first; the editor holds its drop while busy.
  // ---------------------------------------------------------------------------------------
  assign bm_drop             = adm_drop.vld ? adm_drop : enq_drop;
  assign o_evt_drop_core     = bm_drop.vld ? bm_drop : i_evt_drop_ped;
  assign o_evt_drop_ped_busy = bm_drop.vld;
  assign o_evt_qdrop         = adm_qdrop.vld ? adm_qdrop : enq_qdrop;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  a_trc_bm_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(adm_trc_d2_vld && enq_trc_u.vld))
  else $error("ita_bm: two packet-trace records of the buffer manager in one cycle");
  a_desc_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_desc_vld |-> (32'(desc_count) < DESC_CREDITS) || desc_pop)
  else $error("ita_bm: descriptor FIFO overflow (more than DESC_CREDITS outstanding)");
  a_desc_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done_r |-> !i_desc_vld)
  else $error("ita_bm: descriptor before the init sweep finished");
  a_rd_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done_r |-> !i_rd_req.vld)
  else $error("ita_bm: cell read before the init sweep finished");
  a_drop_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(adm_drop.vld && enq_drop.vld) && !(adm_wq_push && enq_wq_push))
  else $error("ita_bm: join and enqueue stage dropped in one cycle");
  a_drop_ped_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_evt_drop_ped.vld && o_evt_drop_ped_busy |=> i_evt_drop_ped.vld)
  else $error("ita_bm: editor drop event withdrawn while busy");

endmodule : ita_bm
