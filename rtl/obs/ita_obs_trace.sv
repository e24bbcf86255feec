// ita_obs_trace: packet tracer of the observability unit.
//
// Function: takes the eleven stage taps (trc_bus_t, at most one record per tap per cycle),
// stamps each record with i_ts, holds it in its stage FIFO (4 entries, flops) and merges the
// FIFOs round-robin, up to two records per cycle, into the record RAM of CFG.TRACE_RECORDS
// slots (two ita_ram_1r1w banks, even and odd slots), written in slot order. Stop mode: once
// every slot is written, records are counted in LOST_FULL; wrap mode overwrites the oldest.
// A record that finds its stage FIFO full is counted in LOST_BUSY. IRQ_OBS_TRACE pulses
// once per merged record with its last flag. Table access: TBL_OBS_TRC_CTRL
// (control, status, count) and TBL_OBS_TRC_REC (one record per slot). Specification chapter
// "Packet tracer".
// Latency: tap to FIFO 1 cycle, FIFO head to merge register 1 cycle, merge register to RAM
// write 1 cycle; interrupt the cycle after the write. Table access: request in cycle 0,
// decoded and registered in cycle 1 (RAM read, control write and clear), answer on
// o_ta_rsp in cycle 3, every access.
// Handshakes: none; taps and table requests are one-cycle pulses, never refused.
module ita_obs_trace
  import ita_cfg_pkg::*;
  import ita_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  logic     i_clk,
    input  logic     i_rst_n,
    // Timestamp of the control unit
    input  ts_t      i_ts,
    // Stage taps
    input  trc_bus_t i_trc,
    // Table-access bus
    input  ta_req_t  i_ta_req,
    output ta_rsp_t  o_ta_rsp,
    // IRQ_OBS_TRACE event
    output logic     o_irq_trace
);

  localparam int unsigned NS = NUM_TRC_STAGES;
  localparam int unsigned D = CFG.TRACE_RECORDS;
  localparam int unsigned AW = $clog2(D);
  localparam int unsigned FD = 4;  // entries of a stage FIFO
  localparam int unsigned SW = $bits(trc_stage_e);
  localparam int unsigned CW = 32;  // status counters
  localparam int unsigned LBW = $clog2(NS + 1);  // records lost to full FIFOs in one cycle
  // Stage FIFO entry: {id, last, data, ts}; RAM word: {stage, id, last, data, ts}.
  localparam int unsigned FW = TRACE_ID_W + 1 + TRC_DATA_W + TS_W;
  localparam int unsigned RW = SW + FW;

  // Record word of TBL_OBS_TRC_REC.
  localparam int unsigned REC_ID_LSB = 64;
  localparam int unsigned REC_STAGE_LSB = 80;
  localparam int unsigned REC_LAST_BIT = 84;
  localparam int unsigned REC_VALID_BIT = 85;
  localparam int unsigned REC_TS_LSB = 96;
  // TBL_OBS_TRC_CTRL entries and fields.
  localparam int unsigned CTRL_IDX_W = 2;
  localparam logic [CTRL_IDX_W-1:0] ENT_CTRL = 2'd0;
  localparam logic [CTRL_IDX_W-1:0] ENT_STATUS = 2'd1;
  localparam logic [CTRL_IDX_W-1:0] ENT_COUNT = 2'd2;
  localparam int unsigned CTRL_EN_BIT = 0;
  localparam int unsigned CTRL_WRAP_BIT = 1;
  localparam int unsigned CTRL_CLR_BIT = 8;
  localparam int unsigned ST_WRAPPED_BIT = 16;
  localparam int unsigned ST_FULL_BIT = 17;
  localparam int unsigned ST_WRITTEN_LSB = 32;
  localparam int unsigned ST_LOST_FULL_LSB = 64;
  localparam int unsigned ST_LOST_BUSY_LSB = 96;

  if (!cfg_check(CFG)) begin : g_cfg_error
    $error("ita_obs_trace: configuration CFG fails cfg_check");
  end
  if (D < 4 || (D & (D - 1)) != 0 || AW > 16 || AW > TA_INDEX_W) begin : g_depth_error
    $error("ita_obs_trace: TRACE_RECORDS must be a power of two from 4 to 65536");
  end
  if ($bits(
          trc_ing_t
      ) > TRC_DATA_W || $bits(
          trc_prs_t
      ) > TRC_DATA_W || $bits(
          trc_em_t
      ) > TRC_DATA_W || $bits(
          trc_lpm_t
      ) > TRC_DATA_W || $bits(
          trc_rsv_t
      ) > TRC_DATA_W || $bits(
          trc_bm_t
      ) > TRC_DATA_W || $bits(
          trc_mcr_t
      ) > TRC_DATA_W || $bits(
          trc_enq_t
      ) > TRC_DATA_W || $bits(
          trc_deq_t
      ) > TRC_DATA_W || $bits(
          trc_edit_t
      ) > TRC_DATA_W || $bits(
          trc_tx_t
      ) > TRC_DATA_W) begin : g_rec_error
    $error("ita_obs_trace: a stage record is wider than TRC_DATA_W");
  end
  if (TRC_DATA_W > REC_ID_LSB || REC_ID_LSB + TRACE_ID_W > REC_STAGE_LSB ||
      REC_STAGE_LSB + SW > REC_LAST_BIT || REC_TS_LSB + TS_W > TA_DATA_W ||
      NS > (1 << SW) || AW > 16) begin : g_layout_error
    $error("ita_obs_trace: record fields do not fit the TBL_OBS_TRC_REC word");
  end

  // Saturating add of a small increment to a status counter.
  function automatic logic [CW-1:0] sat_add(logic [CW-1:0] a, logic [LBW-1:0] inc);
    logic [CW:0] s;
    s = {1'b0, a} + (CW + 1)'(inc);
    return s[CW] ? '1 : s[CW-1:0];
  endfunction

  // -----------------------------------------------------------------------------------------
  // Control registers (written by table access in cycle 1 of a request)
  // -----------------------------------------------------------------------------------------
  logic en_r;
  logic wrap_r;
  logic clr_go;  // clear in this cycle

  // -----------------------------------------------------------------------------------------
  // Stage FIFOs
  // -----------------------------------------------------------------------------------------
  logic [NS-1:0] tap_vld;  // a record offered by the tap (tracer enabled)
  logic [NS-1:0] f_wready;
  logic [NS-1:0] f_rvalid;
  logic [NS-1:0] f_pop;
  logic [NS-1:0] lost_busy;  // a record that found its FIFO full
  logic [FW-1:0] f_rdata[NS];
  logic [$clog2(FD):0] f_count[NS];

  for (genvar s = 0; s < NS; s++) begin : g_fifo
    logic [FW-1:0] wdata;

    assign tap_vld[s]   = en_r && i_trc[s].vld;
    assign lost_busy[s] = tap_vld[s] && !f_wready[s];
    assign wdata        = {i_trc[s].id, i_trc[s].last, i_trc[s].data, i_ts};

    ita_sync_fifo #(
        .W(FW),
        .D(FD)
    ) u_fifo (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_wvalid(tap_vld[s]),
        .o_wready(f_wready[s]),
        .i_wdata (wdata),
        .o_rvalid(f_rvalid[s]),
        .i_rready(f_pop[s]),
        .o_rdata (f_rdata[s]),
        .o_count (f_count[s])
    );
  end

  // -----------------------------------------------------------------------------------------
  // Merge: up to two FIFO heads per cycle into the two merge registers. The first arbiter
  // sees every non-empty FIFO (so each is served within NS cycles), the second the others.
  // -----------------------------------------------------------------------------------------
  logic [NS-1:0] gnt0;
  logic [NS-1:0] gnt1;
  logic [SW-1:0] gnt0_idx;
  logic [SW-1:0] gnt1_idx;
  logic          gnt0_vld;
  logic          gnt1_vld;
  logic [FW-1:0] gnt0_rec;
  logic [FW-1:0] gnt1_rec;

  ita_rr_arb #(
      .N (NS),
      .IW(SW)
  ) u_arb0 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (f_rvalid),
      .i_take   (gnt0_vld),
      .o_gnt    (gnt0),
      .o_gnt_idx(gnt0_idx),
      .o_gnt_vld(gnt0_vld)
  );

  ita_rr_arb #(
      .N (NS),
      .IW(SW)
  ) u_arb1 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (f_rvalid & ~gnt0),
      .i_take   (gnt1_vld),
      .o_gnt    (gnt1),
      .o_gnt_idx(gnt1_idx),
      .o_gnt_vld(gnt1_vld)
  );

  assign f_pop = gnt0 | gnt1;

  always_comb begin : p_gnt_rec
    gnt0_rec = '0;
    gnt1_rec = '0;
    for (int unsigned s = 0; s < NS; s++) begin
      gnt0_rec |= gnt0[s] ? f_rdata[s] : '0;
      gnt1_rec |= gnt1[s] ? f_rdata[s] : '0;
    end
  end

  // Merge register 1 holds a record only with merge register 0 (the second arbiter grants
  // only where the first did).
  logic           m0_vld_r;
  logic           m1_vld_r;
  logic [ RW-1:0] m0_rec_r;  // {stage, id, last, data, ts}
  logic [ RW-1:0] m1_rec_r;
  logic           m0_last;
  logic           m1_last;
  logic [LBW-1:0] lb_cnt_r;  // records lost to full FIFOs in the previous cycle

  assign m0_last = m0_vld_r && m0_rec_r[TRC_DATA_W+TS_W];
  assign m1_last = m1_vld_r && m1_rec_r[TRC_DATA_W+TS_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m0_vld_r <= 1'b0;
      m1_vld_r <= 1'b0;
      lb_cnt_r <= '0;
    end else begin
      m0_vld_r <= gnt0_vld;
      m1_vld_r <= gnt1_vld;
      lb_cnt_r <= LBW'($countones(lost_busy));
    end
  end

  always_ff @(posedge i_clk) begin
    if (gnt0_vld) m0_rec_r <= {gnt0_idx, gnt0_rec};
    if (gnt1_vld) m1_rec_r <= {gnt1_idx, gnt1_rec};
  end

  // -----------------------------------------------------------------------------------------
  // Write pointer, mode and counts. Merge register 0 goes to slot WPTR, register 1 to the
  // next slot. A clear and records in the same cycle: the clear comes first, the records go
  // to slots 0 and 1. In stop mode a record finding every slot written is counted lost.
  // -----------------------------------------------------------------------------------------
  logic [AW-1:0] wptr_r;
  logic          wrapped_r;
  logic          full_r;
  logic [CW-1:0] written_r;
  logic [CW-1:0] lost_full_r;
  logic [CW-1:0] lost_busy_r;
  logic [CW-1:0] complete_r;
  logic          irq_r;
  logic [   7:0] irq_pend_r;  // LAST records merged whose interrupt pulse is still due

  logic [AW-1:0] wptr_b;  // the values after a clear of this cycle
  logic          full_b;
  logic          wrapped_b;
  logic [CW-1:0] written_b;
  logic [CW-1:0] lost_full_b;
  logic [CW-1:0] lost_busy_b;
  logic [CW-1:0] complete_b;
  logic [AW-1:0] slot0;  // slots of merge registers 0 and 1
  logic [AW-1:0] slot1;
  logic          we0;
  logic          we1;
  logic          end_hit;  // a write goes to the last slot
  logic [   1:0] n_we;
  logic [   1:0] n_lf;  // records lost for lack of space in this cycle
  logic [   1:0] n_last;

  assign wptr_b      = clr_go ? '0 : wptr_r;
  assign full_b      = clr_go ? 1'b0 : full_r;
  assign wrapped_b   = clr_go ? 1'b0 : wrapped_r;
  assign written_b   = clr_go ? '0 : written_r;
  assign lost_full_b = clr_go ? '0 : lost_full_r;
  assign lost_busy_b = clr_go ? '0 : lost_busy_r;
  assign complete_b  = clr_go ? '0 : complete_r;
  assign slot0       = wptr_b;
  assign slot1       = wptr_b + AW'(1);
  assign we0         = m0_vld_r && !full_b;
  assign we1         = m1_vld_r && !full_b && (wrap_r || (slot0 != AW'(D - 1)));
  assign end_hit     = (we0 && (slot0 == AW'(D - 1))) || (we1 && (slot1 == AW'(D - 1)));
  assign n_we        = {1'b0, we0} + {1'b0, we1};
  assign n_lf        = {1'b0, m0_vld_r && !we0} + {1'b0, m1_vld_r && !we1};
  assign n_last      = {1'b0, m0_last} + {1'b0, m1_last};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wptr_r      <= '0;
      wrapped_r   <= 1'b0;
      full_r      <= 1'b0;
      written_r   <= '0;
      lost_full_r <= '0;
      lost_busy_r <= '0;
      complete_r  <= '0;
      irq_r       <= 1'b0;
      irq_pend_r  <= '0;
    end else begin
      // One pulse per LAST record: the second of two merged in one cycle pulses a cycle
      // later.
      irq_r       <= (n_last != '0) || (irq_pend_r != '0);
      irq_pend_r  <= irq_pend_r + 8'(n_last) - 8'((n_last != '0) || (irq_pend_r != '0));
      wptr_r      <= wptr_b + AW'(n_we);
      wrapped_r   <= wrapped_b || (end_hit && wrap_r);
      full_r      <= full_b || (end_hit && !wrap_r);
      written_r   <= sat_add(written_b, LBW'(n_we));
      lost_full_r <= sat_add(lost_full_b, LBW'(n_lf));
      lost_busy_r <= sat_add(lost_busy_b, lb_cnt_r);
      complete_r  <= sat_add(complete_b, LBW'(n_last));
    end
  end

  assign o_irq_trace = irq_r;

  // -----------------------------------------------------------------------------------------
  // Record RAM: two banks, even and odd slots, so that two consecutive slots are written in
  // one cycle (one per bank); the read ports serve table access only.
  // -----------------------------------------------------------------------------------------
  logic          ram_re;
  logic [AW-1:0] ram_raddr;
  logic [RW-1:0] ram_rdata;
  logic [   1:0] bank_we;
  logic [AW-2:0] bank_waddr                        [2];
  logic [RW-1:0] bank_wdata                        [2];
  logic [RW-1:0] bank_rdata                        [2];
  logic          rd_odd_r;  // the slot read is odd

  always_comb begin : p_bank_wr
    for (int unsigned k = 0; k < 2; k++) begin
      bank_we[k]    = 1'b0;
      bank_waddr[k] = slot0[AW-1:1];
      bank_wdata[k] = m0_rec_r;
      if (we0 && (slot0[0] == k[0])) begin
        bank_we[k] = 1'b1;
      end else if (we1 && (slot1[0] == k[0])) begin
        bank_we[k]    = 1'b1;
        bank_waddr[k] = slot1[AW-1:1];
        bank_wdata[k] = m1_rec_r;
      end
    end
  end

  for (genvar k = 0; k < 2; k++) begin : g_bank
    ita_ram_1r1w #(
        .W(RW),
        .D(D / 2)
    ) u_ram (
        .i_clk  (i_clk),
        .i_re   (ram_re),
        .i_raddr(ram_raddr[AW-1:1]),
        .o_rdata(bank_rdata[k]),
        .i_we   (bank_we[k]),
        .i_waddr(bank_waddr[k]),
        .i_wdata(bank_wdata[k])
    );
  end

  always_ff @(posedge i_clk) begin
    if (ram_re) rd_odd_r <= ram_raddr[0];
  end

  assign ram_rdata = rd_odd_r ? bank_rdata[1] : bank_rdata[0];

  // -----------------------------------------------------------------------------------------
  // Table access. Cycle 0: decode, register. Cycle 1: RAM read, control write, clear, status
  // sampled. Cycle 2: answer formed. Cycle 3: answer on o_ta_rsp.
  // -----------------------------------------------------------------------------------------
  logic                  own_ctrl;
  logic                  own_rec;
  logic                  req_ok;
  logic [CTRL_IDX_W-1:0] req_ent;

  assign own_ctrl = (i_ta_req.table_id == TBL_OBS_TRC_CTRL);
  assign own_rec  = (i_ta_req.table_id == TBL_OBS_TRC_REC);
  assign req_ent  = i_ta_req.index[CTRL_IDX_W-1:0];

  always_comb begin : p_req_ok
    req_ok = 1'b0;
    if (own_ctrl) begin
      req_ok = (i_ta_req.index[TA_INDEX_W-1:CTRL_IDX_W] == '0) &&
          (!i_ta_req.wr || (req_ent == ENT_CTRL));
    end else if (own_rec) begin
      req_ok = (i_ta_req.index[TA_INDEX_W-1:AW] == '0) && !i_ta_req.wr;
    end
  end

  logic                  t1_vld_r;
  logic                  t1_ok_r;
  logic                  t1_rec_r;  // a record read
  logic                  t1_wr_r;
  logic [  TA_TAG_W-1:0] t1_tag_r;
  logic [        AW-1:0] t1_slot_r;
  logic [CTRL_IDX_W-1:0] t1_ent_r;
  logic [ TA_DATA_W-1:0] t1_wdata_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t1_vld_r <= 1'b0;
    end else begin
      t1_vld_r <= i_ta_req.vld && (own_ctrl || own_rec);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ta_req.vld && (own_ctrl || own_rec)) begin
      t1_ok_r    <= req_ok;
      t1_rec_r   <= own_rec;
      t1_wr_r    <= i_ta_req.wr;
      t1_tag_r   <= i_ta_req.tag;
      t1_slot_r  <= i_ta_req.index[AW-1:0];
      t1_ent_r   <= req_ent;
      t1_wdata_r <= i_ta_req.wdata;
    end
  end

  // clr of a request is ignored by both tables.
  logic unused_clr;
  assign unused_clr = i_ta_req.clr;

  logic ctrl_wr;

  assign ctrl_wr   = t1_vld_r && t1_ok_r && !t1_rec_r && t1_wr_r;
  assign clr_go    = ctrl_wr && t1_wdata_r[CTRL_CLR_BIT];
  assign ram_re    = t1_vld_r && t1_ok_r && t1_rec_r;
  assign ram_raddr = t1_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      en_r   <= 1'b1;
      wrap_r <= 1'b0;
    end else if (ctrl_wr) begin
      en_r   <= t1_wdata_r[CTRL_EN_BIT];
      wrap_r <= t1_wdata_r[CTRL_WRAP_BIT];
    end
  end

  // Cycle 1: the fixed entries sampled, the slot's VALID from the pointer state of this cycle
  // (every write up to the previous cycle, that is up to the request's cycle).
  logic [TA_DATA_W-1:0] fix_rdata;

  always_comb begin : p_fix_rdata
    fix_rdata = '0;
    case (t1_ent_r)
      ENT_CTRL: begin
        // A write answers with the entry as written.
        fix_rdata[CTRL_EN_BIT]   = t1_wr_r ? t1_wdata_r[CTRL_EN_BIT] : en_r;
        fix_rdata[CTRL_WRAP_BIT] = t1_wr_r ? t1_wdata_r[CTRL_WRAP_BIT] : wrap_r;
      end
      ENT_STATUS: begin
        fix_rdata[15:0]                 = 16'(wptr_r);
        fix_rdata[ST_WRAPPED_BIT]       = wrapped_r;
        fix_rdata[ST_FULL_BIT]          = full_r;
        fix_rdata[ST_WRITTEN_LSB+:CW]   = written_r;
        fix_rdata[ST_LOST_FULL_LSB+:CW] = lost_full_r;
        fix_rdata[ST_LOST_BUSY_LSB+:CW] = lost_busy_r;
      end
      ENT_COUNT: fix_rdata[CW-1:0] = complete_r;
      default:   ;
    endcase
  end

  logic                 t2_vld_r;
  logic                 t2_ok_r;
  logic                 t2_rec_r;
  logic                 t2_slot_vld_r;
  logic [ TA_TAG_W-1:0] t2_tag_r;
  logic [TA_DATA_W-1:0] t2_fix_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t2_vld_r <= 1'b0;
    end else begin
      t2_vld_r <= t1_vld_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (t1_vld_r) begin
      t2_ok_r       <= t1_ok_r;
      t2_rec_r      <= t1_rec_r;
      t2_tag_r      <= t1_tag_r;
      t2_slot_vld_r <= wrapped_r || full_r || (t1_slot_r < wptr_r);
      t2_fix_r      <= fix_rdata;
    end
  end

  // Cycle 2: the record word from the RAM data.
  ta_rsp_t rsp_r;
  ta_rsp_t rsp_nxt;

  always_comb begin : p_rsp
    logic [TA_DATA_W-1:0] rec;
    rec = '0;
    rec[TRC_DATA_W-1:0] = ram_rdata[TS_W+:TRC_DATA_W];
    rec[REC_ID_LSB+:TRACE_ID_W] = ram_rdata[TS_W+TRC_DATA_W+1+:TRACE_ID_W];
    rec[REC_STAGE_LSB+:SW] = ram_rdata[RW-1-:SW];
    rec[REC_LAST_BIT] = ram_rdata[TS_W+TRC_DATA_W];
    rec[REC_VALID_BIT] = 1'b1;
    rec[REC_TS_LSB+:TS_W] = ram_rdata[TS_W-1:0];
    rsp_nxt = '0;
    if (t2_vld_r) begin
      rsp_nxt.vld = 1'b1;
      rsp_nxt.tag = t2_tag_r;
      rsp_nxt.err = !t2_ok_r;
      if (t2_ok_r && t2_rec_r) rsp_nxt.rdata = t2_slot_vld_r ? rec : '0;
      else if (t2_ok_r) rsp_nxt.rdata = t2_fix_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r <= '0;
    end else begin
      rsp_r <= rsp_nxt;
    end
  end

  assign o_ta_rsp = rsp_r;

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  for (genvar s = 0; s < NS; s++) begin : g_fifo_chk
    a_pop_nonempty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) f_pop[s] |-> f_rvalid[s])
    else $error("ita_obs_trace: stage %0d FIFO read while empty", s);
  end

  a_gnt_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      gnt0
  ) && $onehot0(
      gnt1
  ) && ((gnt0 & gnt1) == '0))
  else $error("ita_obs_trace: merge grants not one-hot, or one FIFO granted twice");
  a_gnt_vld :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gnt0_vld == (f_rvalid != '0))
  else $error("ita_obs_trace: merge idle with a record waiting, or granted without one");
  a_gnt1_vld :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gnt1_vld == ($countones(f_rvalid) >= 2))
  else $error("ita_obs_trace: second merge grant idle with two records waiting");
  a_gnt_idx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!gnt0_vld || gnt0[gnt0_idx]) && (!gnt1_vld || gnt1[gnt1_idx]))
  else $error("ita_obs_trace: merge grant index does not match the grant");
  a_m1_with_m0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) m1_vld_r |-> m0_vld_r)
  else $error("ita_obs_trace: second merge register without the first");
  a_bank_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (32'(bank_we[0]) + 32'(bank_we[1])) == 32'(n_we))
  else $error("ita_obs_trace: a record write lost between the two banks");
  a_stop_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) full_r && !clr_go |-> (n_we == '0))
  else $error("ita_obs_trace: record written in stop mode with every slot written");
  a_irq_pend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) irq_pend_r != '1)
  else $error("ita_obs_trace: interrupt pulses due beyond their counter");
  a_wptr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wptr_r) < D)
  else $error("ita_obs_trace: write pointer out of range");
  a_full_wptr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) full_r |-> (wptr_r == '0))
  else $error("ita_obs_trace: full with the write pointer not at slot 0");
  a_rsp_zero_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_ta_rsp.vld |-> (o_ta_rsp == '0))
  else $error("ita_obs_trace: response bus not zero outside a response");

  // Conservation of records, counted independently of the status counters: every record
  // taken from a tap is in a stage FIFO, in the merge register, written, or counted lost.
  // Checked while no status counter can have saturated.
`ifndef SYNTHESIS
  int unsigned chk_taken;
  int unsigned chk_written;
  int unsigned chk_lost;
  int unsigned chk_held;
  bit          chk_on;

  always_comb begin : p_chk_held
    chk_held = 0;
    for (int unsigned s = 0; s < NS; s++) begin
      chk_held += 32'(f_count[s]);
    end
    chk_held += 32'(m0_vld_r) + 32'(m1_vld_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_taken   <= 0;
      chk_written <= 0;
      chk_lost    <= 0;
      chk_on      <= 1'b1;
    end else begin
      // A clear restarts the counts with the records held at that cycle.
      if (clr_go) begin
        // The record of the merge register and the FIFO-full losses of this and of the
        // previous cycle are counted after the clear (as the status counters do).
        chk_taken   <= chk_held + 32'($countones(tap_vld)) + 32'(lb_cnt_r);
        chk_written <= 32'(n_we);
        chk_lost    <= 32'($countones(lost_busy)) + 32'(lb_cnt_r) + 32'(n_lf);
      end else begin
        chk_taken   <= chk_taken + 32'($countones(tap_vld));
        chk_written <= chk_written + 32'(n_we);
        chk_lost    <= chk_lost + 32'($countones(lost_busy)) + 32'(n_lf);
      end
      if (chk_taken > 32'h7fff_0000) chk_on <= 1'b0;
    end
  end

  a_conservation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chk_on |->
      (chk_taken == chk_written + chk_lost + chk_held))
  else $error("ita_obs_trace: a record was lost without being counted");
  a_counts_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chk_on |->
      (32'(written_r) == chk_written) && (32'(lost_full_r) + 32'(lost_busy_r) + 32'(lb_cnt_r) ==
      chk_lost))
  else $error("ita_obs_trace: status counts differ from the records written and lost");
`endif

endmodule : ita_obs_trace
