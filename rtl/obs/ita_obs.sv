// ita_obs: observability unit, counters, snapshot, histograms and watermarks.
//
// Function: twelve counter banks (ita_obs_cnt_bank), one per event source: port rx and tx,
// queue enqueue, dequeue and drop, drop reason from ING (bulk events) and from the pipeline
// (the drop table entry is their sum), replicator copies, copy drops per queue and per
// reason, exact-match maintenance, and the latency histogram (ita_obs_hist: one event per
// dequeue, bin by the programmable edges). Watermarks per queue and of the buffer
// (ita_obs_wm). A snapshot request (a write of TBL_OBS_CTRL entry 0, i_snap_req, or the
// freeze of the capture buffer ita_obs_cap) reaches every bank in one cycle; snapshot reads
// are counter-table reads with index bit SNAP.
// Table access: a request for an owned table is checked (else err in the cycle after the
// request); a counter access goes to its bank (both drop banks for the drop table), which
// serves it in a slot without an event or claims one after CLAIM_WAIT cycles; all banks of
// it issue in one cycle, one register per operand takes their values (the banks have none),
// summed in 32-bit halves and answered with one o_ta_rsp pulse with the request's tag. A new
// request replaces one in progress (its bank results are ignored). TBL_OBS_WM and
// TBL_OBS_CTRL are answered in cycle 2. Latency: counter answer in cycle 8, under any event
// load by 24 + V + O (V deferred events of its banks at the claim, O of them older than a
// snapshot request; chapter "Observability unit"). Init: each bank initializes its entries
// after reset while counting every event; o_init_done once all have; accesses wait for it.
module ita_obs
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_obs_pkg::*;
#(
    parameter  cfg_t        CFG = CFG_EDGE,
    localparam int unsigned NQ  = total_queues(CFG)
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // Event bus from the units
    input  evt_bus_t                       i_evt,
    // Timestamp and dequeue responses (latency histogram)
    input  ts_t                            i_ts,
    input  deq_rsp_t                       i_deq_rsp,
    // Occupancy in cells per global queue and of the whole buffer (watermarks)
    input  adm_cells_t    [        NQ-1:0] i_q_cells,
    input  cell_cnt_t                      i_buf_used,
    // Snapshot request pulse (from outside the unit; the capture buffer's is internal)
    input  logic                           i_snap_req,
    // Capture buffer: parse results (PRS to RSV), capture tap of the buffer manager, and its
    // IRQ_OBS_CAPTURE pulse
    input  logic                           i_res_vld,
    input  parse_result_t                  i_res,
    input  cap_tap_t                       i_cap_tap,
    input  logic          [CFG.CORE_W-1:0] i_cap_data,
    output logic                           o_irq_capture,
    // Packet-trace taps of the stages, and the tracer's IRQ_OBS_TRACE pulse
    input  trc_bus_t                       i_trc,
    output logic                           o_irq_trace,
    // Every unit's init sweep done (the watermarks start with it)
    input  logic                           i_init_done,
    // Table-access bus
    input  ta_req_t                        i_ta_req,
    output ta_rsp_t                        o_ta_rsp,
    // Init finished: every counter entry initialized
    output logic                           o_init_done
);

  localparam int unsigned NPORTS_ALL = all_ports(CFG);
  localparam int unsigned DEEPEST_D = deepest_bank_depth(CFG);
  localparam int unsigned HW = CNT_HALF_W;
  localparam int unsigned WAIT_W = $clog2(CLAIM_WAIT + 1);
  localparam int unsigned IDX_W = idx_w(DEEPEST_D);  // entry index of the deepest bank
  localparam int unsigned WM_EW = idx_w(NQ + 1);

  if (!cfg_check(CFG)) begin : g_cfg_error
    $error("ita_obs: configuration CFG fails cfg_check");
  end
  if (DEEPEST_D > (1 << OBS_IDX_W) || NPORTS_ALL > (1 << PCNT_PORT_W) || NQ > (1 << QCNT_QID_W) ||
      OBS_SNAP_BIT >= TA_INDEX_W || HIST_IDX_W >= OBS_SNAP_BIT) begin : g_param_error
    $error("ita_obs: counter index layouts too narrow for the configuration");
  end

  // -----------------------------------------------------------------------------------------
  // Init: every bank initializes its entries after reset (ita_obs_cnt_bank) and counts the
  // events meanwhile; accesses and snapshot requests wait until all banks are done.
  // -----------------------------------------------------------------------------------------
  logic [NUM_BANKS-1:0] bank_init_done;
  logic                 init_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
    end else begin
      init_done_r <= &bank_init_done;
    end
  end

  assign o_init_done = init_done_r;

  // -----------------------------------------------------------------------------------------
  // Request decode
  // -----------------------------------------------------------------------------------------
  logic                 own_cnt;  // request for a counter table
  logic                 own_wm;  // request for TBL_OBS_WM
  logic                 own_ctrl;  // request for TBL_OBS_CTRL
  logic                 idx_ok;  // index within the table's layout and range
  logic [NUM_BANKS-1:0] req_banks;  // banks that serve a counter request
  logic [    IDX_W-1:0] req_idx;  // entry within the banks
  logic                 req_snap;  // snapshot read
  logic [    WM_EW-1:0] wm_idx;  // watermark entry (NQ: the buffer)

  always_comb begin : p_decode
    logic [PCNT_PORT_W-1:0] port;
    logic [ QCNT_QID_W-1:0] qid;
    logic [QCNT_KIND_W-1:0] kind;
    logic                   hi_zero;  // index bits above SNAP are zero
    own_cnt   = 1'b0;
    own_wm    = 1'b0;
    own_ctrl  = 1'b0;
    idx_ok    = 1'b0;
    req_banks = '0;
    req_idx   = '0;
    wm_idx    = '0;
    port      = i_ta_req.index[PCNT_PORT_LSB+:PCNT_PORT_W];
    qid       = i_ta_req.index[QCNT_QID_LSB+:QCNT_QID_W];
    kind      = i_ta_req.index[QCNT_KIND_LSB+:QCNT_KIND_W];
    req_snap  = i_ta_req.index[OBS_SNAP_BIT];
    hi_zero   = (i_ta_req.index[TA_INDEX_W-1:OBS_SNAP_BIT+1] == '0);
    case (i_ta_req.table_id)
      TBL_OBS_PORT_CNT: begin
        own_cnt = 1'b1;
        idx_ok  = hi_zero && (i_ta_req.index[OBS_SNAP_BIT-1:PCNT_IDX_W] == '0) &&
            (32'(port) < NPORTS_ALL);
        req_idx = IDX_W'(port);
        if (i_ta_req.index[PCNT_DIR_BIT] == PCNT_TX[0]) req_banks[BANK_TX] = 1'b1;
        else req_banks[BANK_RX] = 1'b1;
      end
      TBL_OBS_Q_CNT: begin
        own_cnt = 1'b1;
        idx_ok  = hi_zero && (i_ta_req.index[OBS_SNAP_BIT-1:QCNT_IDX_W] == '0) &&
            (32'(qid) < NQ) && (kind <= QCNT_KIND_W'(QCNT_DROP));
        req_idx = IDX_W'(qid);
        case (kind)
          QCNT_KIND_W'(QCNT_ENQ): req_banks[BANK_ENQ] = 1'b1;
          QCNT_KIND_W'(QCNT_DEQ): req_banks[BANK_DEQ] = 1'b1;
          default:                req_banks[BANK_QDROP] = 1'b1;
        endcase
      end
      TBL_OBS_DROP_CNT: begin
        own_cnt                   = 1'b1;
        idx_ok                    = hi_zero && (i_ta_req.index[OBS_SNAP_BIT-1:DCNT_IDX_W] == '0);
        req_idx                   = IDX_W'(i_ta_req.index[DCNT_IDX_W-1:0]);
        req_banks[BANK_DROP_ING]  = 1'b1;
        req_banks[BANK_DROP_CORE] = 1'b1;
      end
      TBL_OBS_MC_CNT: begin
        own_cnt = 1'b1;
        idx_ok  = hi_zero && (i_ta_req.index[OBS_SNAP_BIT-1:QCNT_IDX_W] == '0) &&
            (32'(qid) < NQ) && (kind <= QCNT_KIND_W'(MCNT_QDROP));
        req_idx = IDX_W'(qid);
        if (kind == QCNT_KIND_W'(MCNT_COPY)) req_banks[BANK_MC_COPY] = 1'b1;
        else req_banks[BANK_MC_QDROP] = 1'b1;
      end
      TBL_OBS_MC_DROP: begin
        own_cnt                 = 1'b1;
        idx_ok                  = hi_zero && (i_ta_req.index[OBS_SNAP_BIT-1:DCNT_IDX_W] == '0);
        req_idx                 = IDX_W'(i_ta_req.index[DCNT_IDX_W-1:0]);
        req_banks[BANK_MC_DROP] = 1'b1;
      end
      TBL_OBS_EM_CNT: begin
        own_cnt            = 1'b1;
        idx_ok             = hi_zero && (i_ta_req.index[OBS_SNAP_BIT-1:EMCNT_IDX_W] == '0);
        req_idx            = IDX_W'(i_ta_req.index[EMCNT_IDX_W-1:0]);
        req_banks[BANK_EM] = 1'b1;
      end
      TBL_OBS_HIST: begin
        own_cnt = 1'b1;
        idx_ok  = hi_zero && (i_ta_req.index[OBS_SNAP_BIT-1:HIST_IDX_W] == '0) &&
            (32'(i_ta_req.index[HIST_IDX_W-1:HIST_BIN_W]) < NQ);
        req_idx = IDX_W'(i_ta_req.index[HIST_IDX_W-1:0]);
        req_banks[BANK_HIST] = 1'b1;
      end
      TBL_OBS_WM: begin
        own_wm = 1'b1;
        if (i_ta_req.index[WM_BUF_BIT]) begin
          idx_ok = (i_ta_req.index[TA_INDEX_W-1:WM_BUF_BIT+1] == '0) && (qid == '0);
          wm_idx = WM_EW'(NQ);
        end else begin
          idx_ok = (i_ta_req.index[TA_INDEX_W-1:WM_IDX_W] == '0) && (32'(qid) < NQ);
          wm_idx = WM_EW'(qid);
        end
      end
      TBL_OBS_CTRL: begin
        own_ctrl = 1'b1;
        idx_ok   = (i_ta_req.index[TA_INDEX_W-1:CTRL_IDX_W] == '0);
      end
      default: ;
    endcase
  end

  logic take_req;  // a valid read of a counter table: start it
  logic fix_req;  // a valid access of TBL_OBS_WM (read) or TBL_OBS_CTRL (read or write)
  logic bad_req;  // an owned table, but refused: err
  logic cnt_ok;
  logic fix_ok;

  assign cnt_ok   = own_cnt && idx_ok && !i_ta_req.wr && !(req_snap && i_ta_req.clr);
  assign fix_ok   = (own_wm && idx_ok && !i_ta_req.wr) || (own_ctrl && idx_ok);
  assign take_req = i_ta_req.vld && cnt_ok;
  assign fix_req  = i_ta_req.vld && fix_ok;
  assign bad_req  = i_ta_req.vld && (own_cnt || own_wm || own_ctrl) && !cnt_ok && !fix_ok;

  // -----------------------------------------------------------------------------------------
  // Control table: snapshot request and status, histogram bin edges
  // -----------------------------------------------------------------------------------------
  logic                       snap_go_r;  // the snapshot cycle (to every bank)
  logic                       cap_snap_req;  // counter freeze of the capture buffer
  ta_rsp_t                    cap_ta_rsp;
  logic    [SNAP_COUNT_W-1:0] snap_cnt_r;
  ts_t                        snap_ts_r;
  ts_t     [  HIST_EDGES-1:0] edge_r;
  logic    [   NUM_BANKS-1:0] bank_busy;
  logic    [  CTRL_IDX_W-1:0] ctrl_idx;
  logic                       ctrl_wr;

  assign ctrl_idx = i_ta_req.index[CTRL_IDX_W-1:0];
  assign ctrl_wr  = fix_req && own_ctrl && i_ta_req.wr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_go_r  <= 1'b0;
      snap_cnt_r <= '0;
      snap_ts_r  <= '0;
      for (int unsigned e = 0; e < HIST_EDGES; e++) edge_r[e] <= hist_edge_reset(e);
    end else begin
      snap_go_r <= init_done_r && (i_snap_req || cap_snap_req ||
          (ctrl_wr && (ctrl_idx == CTRL_IDX_W'(CTRL_SNAP))));
      if (snap_go_r) begin
        snap_cnt_r <= snap_cnt_r + SNAP_COUNT_W'(1);
        snap_ts_r  <= i_ts;
      end
      if (ctrl_wr && (ctrl_idx != CTRL_IDX_W'(CTRL_SNAP))) begin
        edge_r[ctrl_idx-CTRL_IDX_W'(1)] <= i_ta_req.wdata[TS_W-1:0];
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Watermarks
  // -----------------------------------------------------------------------------------------
  logic [31:0] wm_rdata;

  ita_obs_wm #(
      .CFG(CFG)
  ) u_wm (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (i_init_done),
      .i_q_cells (i_q_cells),
      .i_buf_used(i_buf_used),
      .i_rd      (fix_req && own_wm),
      .i_clr     (i_ta_req.clr),
      .i_idx     (wm_idx),
      .o_rdata   (wm_rdata)
  );

  // Answer of the fixed-latency tables: registered in cycle 1, on o_ta_rsp in cycle 2. The
  // control entry is read after the write of the request cycle.
  logic                  fix_vld_r;
  logic                  fix_wm_r;
  logic [  TA_TAG_W-1:0] fix_tag_r;
  logic [CTRL_IDX_W-1:0] fix_idx_r;
  logic [ TA_DATA_W-1:0] ctrl_rdata;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fix_vld_r <= 1'b0;
    end else begin
      fix_vld_r <= fix_req;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fix_req) begin
      fix_wm_r  <= own_wm;
      fix_tag_r <= i_ta_req.tag;
      fix_idx_r <= ctrl_idx;
    end
  end

  always_comb begin : p_ctrl_rdata
    ctrl_rdata = '0;
    if (fix_idx_r == CTRL_IDX_W'(CTRL_SNAP)) begin
      // During init the banks' pending flags mean entries not yet initialized, no copy.
      ctrl_rdata[SNAP_BUSY_BIT] = (init_done_r && (bank_busy != '0)) || snap_go_r;
      ctrl_rdata[SNAP_COUNT_LSB+:SNAP_COUNT_W] = snap_cnt_r;
      ctrl_rdata[SNAP_TS_LSB+:TS_W] = snap_ts_r;
    end else begin
      ctrl_rdata[TS_W-1:0] = edge_r[fix_idx_r-CTRL_IDX_W'(1)];
    end
  end

  // -----------------------------------------------------------------------------------------
  // Counter access in progress. Every bank of the access issues it in one cycle (bank_go);
  // its result is in the banks' S3 three cycles later and, for a snapshot RAM word, on the
  // bank's o_acc_val in the cycle after (the done cycle). iss_r follows the issue to the done
  // cycle; a new request, an error answer or a fixed-latency access clears it, so that a
  // result of a replaced access is never collected.
  // -----------------------------------------------------------------------------------------
  localparam int unsigned ISS_S3 = 2;  // iss_r bit of the S3 cycle
  localparam int unsigned ISS_DONE = 3;  // iss_r bit of the done cycle

  logic act_r;  // an access is in progress
  logic [NUM_BANKS-1:0] need_r;  // banks that serve it
  logic [NUM_BANKS-1:0] pend_r;  // banks that have not issued it yet
  logic [ISS_DONE:0] iss_r;  // the access issued 1 to ISS_DONE + 1 cycles ago
  logic got_r;  // the banks' values are collected
  logic [IDX_W-1:0] idx_r;
  logic clr_r;
  logic snap_r;
  logic [TA_TAG_W-1:0] tag_r;
  logic [WAIT_W-1:0] wait_r;  // cycles waited for a slot, saturating at CLAIM_WAIT
  logic claim;
  logic all_got;  // every bank has returned: sum and answer

  logic [NUM_BANKS-1:0] bank_ready;
  logic [NUM_BANKS-1:0] bank_go;  // issue in every bank of the access in the same cycle
  logic [NUM_BANKS-1:0] bank_s3;
  logic [NUM_BANKS-1:0] bank_ram;
  logic [NUM_BANKS-1:0] bank_done;
  obs_cnt_t bank_val[NUM_BANKS];

  assign claim   = (32'(wait_r) >= CLAIM_WAIT);
  assign bank_go = (init_done_r && ((pend_r & ~bank_ready) == '0)) ? pend_r : '0;
  assign all_got = act_r && got_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_r  <= 1'b0;
      need_r <= '0;
      pend_r <= '0;
      iss_r  <= '0;
      got_r  <= 1'b0;
      wait_r <= '0;
    end else begin
      iss_r <= {iss_r[ISS_DONE-1:0], (bank_go != '0)};
      if (take_req) begin
        // A new request replaces the one in progress.
        act_r  <= 1'b1;
        need_r <= req_banks;
        pend_r <= req_banks;
        iss_r  <= '0;
        got_r  <= 1'b0;
        wait_r <= '0;
      end else if (bad_req || fix_req || all_got) begin
        act_r  <= 1'b0;
        need_r <= '0;
        pend_r <= '0;
        iss_r  <= '0;
        got_r  <= 1'b0;
      end else begin
        pend_r <= pend_r & ~bank_go;
        if (act_r && iss_r[ISS_DONE]) got_r <= 1'b1;
        if (!claim && init_done_r && (pend_r != '0)) wait_r <= wait_r + WAIT_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_req) begin
      idx_r  <= req_idx;
      clr_r  <= i_ta_req.clr;
      snap_r <= req_snap;
      tag_r  <= i_ta_req.tag;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Banks
  // -----------------------------------------------------------------------------------------
  obs_evt_t bank_evt [NUM_BANKS];
  obs_evt_t hist_evt;

  // One event of a class: one packet and its bytes.
  function automatic obs_evt_t one_evt(cnt_evt_t e, bit with_bytes);
    obs_evt_t v;
    v.vld   = e.vld;
    v.idx   = OBS_IDX_W'(e.idx);
    v.pkts  = BULK_PKT_W'(1);
    v.bytes = with_bytes ? BULK_BYTE_W'(e.bytes) : '0;
    return v;
  endfunction

  always_comb begin : p_evt
    bank_evt[BANK_RX]             = one_evt(i_evt.rx, 1'b1);
    bank_evt[BANK_TX]             = one_evt(i_evt.tx, 1'b1);
    bank_evt[BANK_ENQ]            = one_evt(i_evt.enq, 1'b1);
    bank_evt[BANK_DEQ]            = one_evt(i_evt.deq, 1'b1);
    bank_evt[BANK_QDROP]          = one_evt(i_evt.qdrop, 1'b1);
    bank_evt[BANK_DROP_ING].vld   = i_evt.drop_ing.vld;
    bank_evt[BANK_DROP_ING].idx   = OBS_IDX_W'(i_evt.drop_ing.idx);
    bank_evt[BANK_DROP_ING].pkts  = i_evt.drop_ing.pkts;
    bank_evt[BANK_DROP_ING].bytes = i_evt.drop_ing.bytes;
    bank_evt[BANK_DROP_CORE]      = one_evt(i_evt.drop_core, 1'b1);
    bank_evt[BANK_MC_COPY]        = one_evt(i_evt.mc_copy, 1'b1);
    bank_evt[BANK_MC_QDROP]       = one_evt(i_evt.mc_qdrop, 1'b1);
    bank_evt[BANK_MC_DROP]        = one_evt(i_evt.mc_drop, 1'b1);
    bank_evt[BANK_EM]             = one_evt(i_evt.em, 1'b0);
    bank_evt[BANK_HIST]           = hist_evt;
  end

  ita_obs_hist #(
      .CFG(CFG)
  ) u_hist (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_deq_rsp(i_deq_rsp),
      .i_ts     (i_ts),
      .i_edge   (edge_r),
      .o_evt    (hist_evt)
  );

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    localparam int unsigned D = bank_depth(CFG, b);
    localparam int unsigned AW = idx_w(D);

    ita_obs_cnt_bank #(
        .CFG       (CFG),
        .DEPTH     (D),
        .EVT_PKT_W (bank_pkt_w(b)),
        .EVT_BYTE_W(bank_byte_w(b)),
        .HAS_BYTES (bank_has_bytes(b))
    ) u_bank (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .o_init_done(bank_init_done[b]),
        .i_evt      (bank_evt[b]),
        .i_snap_req (snap_go_r),
        .o_copy_busy(bank_busy[b]),
        .i_acc_pend (pend_r[b]),
        .i_acc_claim(claim),
        .i_acc_idx  (AW'(idx_r)),
        .i_acc_clr  (clr_r),
        .i_acc_snap (snap_r),
        .o_acc_ready(bank_ready[b]),
        .i_acc_go   (bank_go[b]),
        .o_acc_s3   (bank_s3[b]),
        .o_acc_ram  (bank_ram[b]),
        .o_acc_val  (bank_val[b]),
        .o_acc_done (bank_done[b])
    );
  end

  // -----------------------------------------------------------------------------------------
  // Results: the ingress drop bank or the single bank into operand A, the pipeline drop bank
  // into operand B (zero for the single-bank tables). In the S3 cycle each operand register
  // takes its bank's value (need_r selects one bank per operand) and notes whether the value
  // is the snapshot RAM word instead; in the done cycle the bank shows that word on the same
  // output and it replaces the value. Then a 64-bit sum in two stages.
  // -----------------------------------------------------------------------------------------
  logic     [NUM_BANKS-1:0] sel_a;  // the operand A bank of the access in progress
  logic                     sel_b;  // the access reads the pipeline drop bank (operand B)
  logic                     s3_now;  // the access in progress is in its banks' S3
  logic                     done_now;  // ... in its done cycle
  obs_cnt_t                 val_a;
  logic                     ram_a;
  obs_cnt_t                 res_a_r;
  obs_cnt_t                 res_b_r;
  logic                     ram_a_r;  // operand A is the snapshot RAM word of its bank
  logic                     ram_b_r;

  always_comb begin : p_sel
    sel_a = need_r;
    sel_a[BANK_DROP_CORE] = 1'b0;
  end

  assign sel_b    = need_r[BANK_DROP_CORE];
  assign s3_now   = act_r && iss_r[ISS_S3];
  assign done_now = act_r && iss_r[ISS_DONE];

  // One bank per operand: an AND-OR selection.
  always_comb begin : p_res_a
    val_a = '0;
    ram_a = 1'b0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      if (sel_a[b]) begin
        val_a = val_a | bank_val[b];
        ram_a = ram_a | bank_ram[b];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_now) begin
      res_a_r <= val_a;
      ram_a_r <= ram_a;
    end else if (done_now && ram_a_r) begin
      res_a_r <= val_a;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_req) begin
      res_b_r <= '0;
      ram_b_r <= 1'b0;
    end else if (s3_now && sel_b) begin
      res_b_r <= bank_val[BANK_DROP_CORE];
      ram_b_r <= bank_ram[BANK_DROP_CORE];
    end else if (done_now && ram_b_r) begin
      res_b_r <= bank_val[BANK_DROP_CORE];
    end
  end

  // Sum stage 1: low halves
  logic                sum1_vld_r;
  logic [TA_TAG_W-1:0] sum1_tag_r;
  logic [        HW:0] sum1_lo_p_r;
  logic [        HW:0] sum1_lo_b_r;
  logic [      HW-1:0] sum1_hi_ap_r;
  logic [      HW-1:0] sum1_hi_bp_r;
  logic [      HW-1:0] sum1_hi_ab_r;
  logic [      HW-1:0] sum1_hi_bb_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum1_vld_r <= 1'b0;
    end else begin
      sum1_vld_r <= all_got && !take_req && !bad_req && !fix_req;
    end
  end

  always_ff @(posedge i_clk) begin
    if (all_got) begin
      sum1_tag_r   <= tag_r;
      sum1_lo_p_r  <= {1'b0, res_a_r.pkts[HW-1:0]} + {1'b0, res_b_r.pkts[HW-1:0]};
      sum1_lo_b_r  <= {1'b0, res_a_r.bytes[HW-1:0]} + {1'b0, res_b_r.bytes[HW-1:0]};
      sum1_hi_ap_r <= res_a_r.pkts[CNT_W-1:HW];
      sum1_hi_bp_r <= res_b_r.pkts[CNT_W-1:HW];
      sum1_hi_ab_r <= res_a_r.bytes[CNT_W-1:HW];
      sum1_hi_bb_r <= res_b_r.bytes[CNT_W-1:HW];
    end
  end

  // Sum stage 2: high halves with the carry, into the response register
  obs_cnt_t sum2;
  ta_rsp_t  rsp_r;
  ta_rsp_t  rsp_nxt;

  always_comb begin : p_sum2
    sum2.pkts  = {sum1_hi_ap_r + sum1_hi_bp_r + HW'(sum1_lo_p_r[HW]), sum1_lo_p_r[HW-1:0]};
    sum2.bytes = {sum1_hi_ab_r + sum1_hi_bb_r + HW'(sum1_lo_b_r[HW]), sum1_lo_b_r[HW-1:0]};
  end

  // An err answer goes out the cycle after its request, straight from the request decode; a
  // fixed-latency answer or a sum finishing in the same cycle belongs to a request that the
  // erroneous one replaced, and is dropped; likewise a sum under a fixed-latency answer.
  always_comb begin : p_rsp
    rsp_nxt = '0;
    if (bad_req) begin
      rsp_nxt.vld = 1'b1;
      rsp_nxt.tag = i_ta_req.tag;
      rsp_nxt.err = 1'b1;
    end else if (fix_vld_r) begin
      rsp_nxt.vld   = 1'b1;
      rsp_nxt.tag   = fix_tag_r;
      rsp_nxt.rdata = fix_wm_r ? TA_DATA_W'(wm_rdata) : ctrl_rdata;
    end else if (sum1_vld_r) begin
      rsp_nxt.vld   = 1'b1;
      rsp_nxt.tag   = sum1_tag_r;
      rsp_nxt.rdata = sum2;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r <= '0;
    end else begin
      rsp_r <= rsp_nxt;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Packet tracer (chapter "Packet tracer"): owns TBL_OBS_TRC_CTRL and TBL_OBS_TRC_REC, which
  // the decode above does not claim. CTL has one access outstanding; an answer of the tracer
  // in the cycle of a late counter answer (of an access CTL gave up) wins.
  // -----------------------------------------------------------------------------------------
  ta_rsp_t trc_rsp;

  ita_obs_trace #(
      .CFG(CFG)
  ) u_trace (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_ts       (i_ts),
      .i_trc      (i_trc),
      .i_ta_req   (i_ta_req),
      .o_ta_rsp   (trc_rsp),
      .o_irq_trace(o_irq_trace)
  );

  // -----------------------------------------------------------------------------------------
  // Capture buffer (chapter section "Capture buffer"): owns TBL_OBS_CAP_CFG, _META and
  // _BYTES, which the decode above does not claim, and answers them itself.
  // -----------------------------------------------------------------------------------------
  ita_obs_cap #(
      .CFG(CFG)
  ) u_cap (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_res_vld (i_res_vld),
      .i_res     (i_res),
      .i_tap     (i_cap_tap),
      .i_tap_data(i_cap_data),
      .i_ta_req  (i_ta_req),
      .o_ta_rsp  (cap_ta_rsp),
      .o_snap_req(cap_snap_req),
      .o_irq     (o_irq_capture)
  );

  assign o_ta_rsp = trc_rsp.vld ? trc_rsp : (cap_ta_rsp.vld ? cap_ta_rsp : rsp_r);

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  a_pend_in_need :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pend_r & ~need_r) == '0)
  else $error("ita_obs: bank pending outside the access");
  // The banks of the access have their values in S3 and done exactly when the unit expects
  // them (the banks keep no result register).
  a_s3_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_now |-> ((bank_s3 & need_r) == need_r))
  else $error("ita_obs: a bank of the access is not in S3 in the cycle expected");
  a_done_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_now |-> ((bank_done & need_r) == need_r))
  else $error("ita_obs: a bank of the access has not done it in the cycle expected");
  a_got_after_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) got_r |-> (pend_r == '0))
  else $error("ita_obs: bank results before every bank took the access");
  a_one_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(iss_r))
  else $error("ita_obs: an access issued twice");
  a_need_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) act_r |-> ($onehot(
      need_r
  ) || (need_r == ((NUM_BANKS)'(1) << BANK_DROP_ING | (NUM_BANKS)'(1) << BANK_DROP_CORE))))
  else $error("ita_obs: access served by an unexpected set of banks");
  // Both drop banks of a drop-table access issue it in the same cycle.
  a_drop_pair_go :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pend_r[BANK_DROP_ING] && pend_r[BANK_DROP_CORE] |->
      (bank_go[BANK_DROP_ING] == bank_go[BANK_DROP_CORE]))
  else $error("ita_obs: drop banks issued an access in different cycles");
  a_rsp_zero_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_ta_rsp.vld |-> (o_ta_rsp == '0))
  else $error("ita_obs: response bus not zero outside a response");
  a_req_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ta_req.vld |=> !i_ta_req.vld)
  else $error("ita_obs: table-access request longer than one cycle");
  a_decode_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({take_req, fix_req, bad_req}))
  else $error("ita_obs: request decoded into more than one kind");

endmodule : ita_obs
