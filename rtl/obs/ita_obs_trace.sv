// ita_obs_trace: packet tracer of the observability unit.
//
// Function: takes the eleven stage taps (trc_bus_t, at most one record per tap per cycle),
// stamps each record with i_ts and registers every record of the cycle (R1). In the next
// cycle (W) the records of that cycle take consecutive slots of the record RAM from WPTR, in
// stage order, and are written there all in the same cycle, into NB = 16 ita_ram_1r1w slot
// banks (slot bits 3:0 select the bank; the at most eleven consecutive slots of one cycle
// fall into different banks) or, where such banks would be too shallow for RAM tiles, into
// one bank of every slot per tap (a slot register notes the tap). No record waits, so
// none can be lost for lack of room (LOST_BUSY is always 0). Stop mode: records that find
// every slot written are counted in LOST_FULL; wrap mode overwrites the oldest. IRQ_OBS_TRACE
// pulses once per record with its last flag. Table access: TBL_OBS_TRC_CTRL (control,
// status, count) and TBL_OBS_TRC_REC (one record per slot). Specification chapter "Packet
// tracer".
// Latency: tap to R1 1 cycle, R1 to the RAM write (W) 1 cycle; interrupt the cycle after the
// write. Table access: request in cycle 0, decoded and registered in cycle 1 (RAM read,
// control write and clear), answer on o_ta_rsp in cycle 3, every access.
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
  // Banks: the smallest power of two that is at least the taps, so that the at most NS
  // consecutive slots of one cycle fall into NS different banks.
  localparam int unsigned BW = $clog2(NS);
  localparam int unsigned NB = 1 << BW;
  localparam int unsigned BD = D / NB;  // words per bank
  // Slot banks of fewer words than this are flops in the RAM map (below its register-file
  // depth); the record RAM is then one bank of D words per tap instead (stage banks).
  localparam int unsigned SLOT_BANK_MIN_D = 16;
  localparam bit BY_STAGE = (BD < SLOT_BANK_MIN_D);
  localparam int unsigned SW = $bits(trc_stage_e);
  localparam int unsigned CW = 32;  // status counters
  localparam int unsigned LBW = $clog2(NS + 1);  // records of one cycle, 0 to NS
  localparam int unsigned PW = 16;  // interrupt pulses due
  // R1 entry per tap: {id, last, data}; RAM word: {stage, id, last, data, ts}.
  localparam int unsigned FW = TRACE_ID_W + 1 + TRC_DATA_W;
  localparam int unsigned RW = SW + FW + TS_W;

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
  if (D < 2 * NB || (D & (D - 1)) != 0 || AW > 16 || AW > TA_INDEX_W) begin : g_depth_error
    $error("ita_obs_trace: TRACE_RECORDS must be a power of two from 32 to 65536");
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
  logic                    en_r;
  logic                    wrap_r;
  logic                    clr_go;  // clear in this cycle

  // -----------------------------------------------------------------------------------------
  // R1: every record offered in this cycle, with its place among them (the number of records
  // of lower stages in the same cycle) and the cycle's timestamp. Nothing is refused.
  // -----------------------------------------------------------------------------------------
  logic [ NS-1:0]          tap_vld;  // a record offered by the tap (tracer enabled)
  logic [ NS-1:0][LBW-1:0] tap_off;
  logic [LBW-1:0]          tap_n;

  always_comb begin : p_tap_off
    logic [LBW-1:0] n;
    n = '0;
    for (int unsigned s = 0; s < NS; s++) begin
      tap_vld[s] = en_r && i_trc[s].vld;
      tap_off[s] = n;
      n          = n + LBW'(tap_vld[s]);
    end
    tap_n = n;
  end

  logic [ NS-1:0]          r1_vld_r;
  logic [ NS-1:0][LBW-1:0] r1_off_r;
  logic [LBW-1:0]          r1_n_r;
  logic [ NS-1:0][ FW-1:0] r1_rec_r;  // {id, last, data}
  ts_t                     r1_ts_r;
  logic [ NS-1:0]          r1_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_vld_r <= '0;
      r1_n_r   <= '0;
    end else begin
      r1_vld_r <= tap_vld;
      r1_n_r   <= tap_n;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned s = 0; s < NS; s++) begin
      if (tap_vld[s]) begin
        r1_off_r[s] <= tap_off[s];
        r1_rec_r[s] <= {i_trc[s].id, i_trc[s].last, i_trc[s].data};
      end
    end
    if (tap_vld != '0) r1_ts_r <= i_ts;
  end

  always_comb begin : p_r1_last
    for (int unsigned s = 0; s < NS; s++) begin
      r1_last[s] = r1_vld_r[s] && r1_rec_r[s][TRC_DATA_W];
    end
  end

  // -----------------------------------------------------------------------------------------
  // W: write pointer, mode and counts. The record of offset k goes to slot WPTR + k. A clear
  // and records in the same cycle: the clear comes first, the records go to slots 0 up. In
  // stop mode a record whose slot would be past the last one is counted lost.
  // -----------------------------------------------------------------------------------------
  logic [ AW-1:0]         wptr_r;
  logic                   wrapped_r;
  logic                   full_r;
  logic [ CW-1:0]         written_r;
  logic [ CW-1:0]         lost_full_r;
  logic [ CW-1:0]         complete_r;
  logic                   irq_r;
  logic [ PW-1:0]         irq_pend_r;  // LAST records taken whose interrupt pulse is still due

  logic [ AW-1:0]         wptr_b;  // the values after a clear of this cycle
  logic                   full_b;
  logic                   wrapped_b;
  logic [ CW-1:0]         written_b;
  logic [ CW-1:0]         lost_full_b;
  logic [ CW-1:0]         complete_b;
  logic [   AW:0]         sum_n;  // WPTR + records of the cycle, carry past the last slot
  logic                   end_hit;  // a record goes to the last slot, or past it
  logic [LBW-1:0]         n_we;
  logic [LBW-1:0]         n_lf;  // records lost for lack of space in this cycle
  logic [LBW-1:0]         n_last;

  logic [ NS-1:0]         we;  // the record of tap s is written
  logic [ NS-1:0][AW-1:0] slot;  // its slot

  assign wptr_b      = clr_go ? '0 : wptr_r;
  assign full_b      = clr_go ? 1'b0 : full_r;
  assign wrapped_b   = clr_go ? 1'b0 : wrapped_r;
  assign written_b   = clr_go ? '0 : written_r;
  assign lost_full_b = clr_go ? '0 : lost_full_r;
  assign complete_b  = clr_go ? '0 : complete_r;
  assign sum_n       = {1'b0, wptr_b} + (AW + 1)'(r1_n_r);
  assign end_hit     = !full_b && sum_n[AW];

  always_comb begin : p_slot
    logic [AW:0] s_ext;
    for (int unsigned s = 0; s < NS; s++) begin
      s_ext   = {1'b0, wptr_b} + (AW + 1)'(r1_off_r[s]);
      slot[s] = s_ext[AW-1:0];
      we[s]   = r1_vld_r[s] && !full_b && (wrap_r || !s_ext[AW]);
    end
  end

  assign n_we   = LBW'($countones(we));
  assign n_lf   = r1_n_r - n_we;
  assign n_last = LBW'($countones(r1_last));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wptr_r      <= '0;
      wrapped_r   <= 1'b0;
      full_r      <= 1'b0;
      written_r   <= '0;
      lost_full_r <= '0;
      complete_r  <= '0;
      irq_r       <= 1'b0;
      irq_pend_r  <= '0;
    end else begin
      // One pulse per LAST record: those of one cycle after the first pulse a cycle apart.
      irq_r       <= (n_last != '0) || (irq_pend_r != '0);
      irq_pend_r  <= irq_pend_r + PW'(n_last) - PW'((n_last != '0) || (irq_pend_r != '0));
      // Stop mode ends at slot 0 with every slot written (FULL); wrap mode goes round.
      wptr_r      <= full_b ? wptr_b : (end_hit && !wrap_r) ? '0 : sum_n[AW-1:0];
      wrapped_r   <= wrapped_b || (end_hit && wrap_r);
      full_r      <= full_b || (end_hit && !wrap_r);
      written_r   <= sat_add(written_b, n_we);
      lost_full_r <= sat_add(lost_full_b, n_lf);
      complete_r  <= sat_add(complete_b, n_last);
    end
  end

  assign o_irq_trace = irq_r;

  // -----------------------------------------------------------------------------------------
  // Record RAM, in one of two organizations chosen by the configuration (BY_STAGE); both
  // write every record of R1 in the cycle W and read one slot for table access, with the
  // same latency. The read ports serve table access only.
  // Slot banks (BY_STAGE 0): NB banks, slot bits BW-1:0 the bank. The records of one cycle
  // take the consecutive slots from WPTR, so bank b takes the slot among WPTR .. WPTR + NB - 1
  // whose low bits are b: its word is WPTR's, or the next one for the banks below WPTR's.
  // Stage banks (BY_STAGE 1): one bank of D words per tap, written at the slot of that tap's
  // record (one record per tap per cycle, so one write per bank), and a register per slot
  // with the stage whose bank holds the slot's record; a read selects that bank.
  // -----------------------------------------------------------------------------------------
  logic          ram_re;
  logic [AW-1:0] ram_raddr;
  logic [RW-1:0] ram_rdata;

  if (!BY_STAGE) begin : g_slot_banks
    logic [   NB-1:0][NS-1:0] bank_sel;  // tap s writes bank b
    logic [   NB-1:0]         bank_we;
    logic [AW-BW-1:0]         bank_waddr                          [NB];
    logic [   RW-1:0]         bank_wdata                          [NB];
    logic [   RW-1:0]         bank_rdata                          [NB];
    logic [   BW-1:0]         rd_bank_r;  // bank of the slot read

    always_comb begin : p_bank_wr
      for (int unsigned b = 0; b < NB; b++) begin
        logic [SW-1:0] stage;
        logic [FW-1:0] rec;
        stage = '0;
        rec   = '0;
        for (int unsigned s = 0; s < NS; s++) begin
          bank_sel[b][s] = we[s] && (slot[s][BW-1:0] == BW'(b));
          stage |= bank_sel[b][s] ? SW'(s) : '0;
          rec |= bank_sel[b][s] ? r1_rec_r[s] : '0;
        end
        // Power-up: no write before the reset has set the registers.
        bank_we[b]    = i_rst_n && (bank_sel[b] != '0);
        bank_waddr[b] = wptr_b[AW-1:BW] + (AW - BW)'(BW'(b) < wptr_b[BW-1:0]);
        bank_wdata[b] = {stage, rec, r1_ts_r};
      end
    end

    for (genvar b = 0; b < NB; b++) begin : g_bank
      ita_ram_1r1w #(
          .W(RW),
          .D(BD)
      ) u_ram (
          .i_clk  (i_clk),
          .i_re   (ram_re && (ram_raddr[BW-1:0] == BW'(b))),
          .i_raddr(ram_raddr[AW-1:BW]),
          .o_rdata(bank_rdata[b]),
          .i_we   (bank_we[b]),
          .i_waddr(bank_waddr[b]),
          .i_wdata(bank_wdata[b])
      );
    end

    always_ff @(posedge i_clk) begin
      if (ram_re) rd_bank_r <= ram_raddr[BW-1:0];
    end

    assign ram_rdata = bank_rdata[rd_bank_r];

    // The slots of one cycle are consecutive and fewer than the banks: each bank takes at
    // most one record, and every record written goes to exactly one bank.
    for (genvar b = 0; b < NB; b++) begin : g_bank_chk
      a_bank_one :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(bank_sel[b]))
      else $error("ita_obs_trace: two records for bank %0d in one cycle", b);
    end

    for (genvar t = 0; t < NS; t++) begin : g_slot_chk
      a_slot_bank :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) we[t] |->
          bank_sel[slot[t][BW-1:0]][t] && (bank_waddr[slot[t][BW-1:0]] == slot[t][AW-1:BW]))
      else $error("ita_obs_trace: record of stage %0d not written at its slot", t);
    end

    a_bank_writes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'($countones(bank_we)) == 32'(n_we))
    else $error("ita_obs_trace: a record write lost between the banks");
  end else begin : g_stage_banks
    logic [SW-1:0] slot_stage_r[D];  // the stage whose bank holds the slot's record
    logic [FW+TS_W-1:0] bank_rdata[NS];
    logic [SW-1:0] rd_stage_r;  // stage of the slot read

    // The slots of one cycle are distinct, so each slot register takes at most one stage.
    // The registers are read only for a slot written since the last clear (VALID).
    always_ff @(posedge i_clk) begin
      for (int unsigned s = 0; s < NS; s++) begin
        if (we[s]) slot_stage_r[slot[s]] <= SW'(s);
      end
    end

    for (genvar t = 0; t < NS; t++) begin : g_bank
      ita_ram_1r1w #(
          .W(FW + TS_W),
          .D(D)
      ) u_ram (
          .i_clk  (i_clk),
          .i_re   (ram_re && (slot_stage_r[ram_raddr] == SW'(t))),
          .i_raddr(ram_raddr),
          .o_rdata(bank_rdata[t]),
          // Power-up: no write before the reset has set the registers.
          .i_we   (i_rst_n && we[t]),
          .i_waddr(slot[t]),
          .i_wdata({r1_rec_r[t], r1_ts_r})
      );
    end

    always_ff @(posedge i_clk) begin
      if (ram_re) rd_stage_r <= slot_stage_r[ram_raddr];
    end

    // A slot's register holds a stage number below NS once the slot is written.
    assign ram_rdata = {rd_stage_r, bank_rdata[(32'(rd_stage_r)<NS)?rd_stage_r : '0]};

    for (genvar t = 0; t < NS; t++) begin : g_slot_chk
      a_slot_stage :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) we[t] && !$isunknown(
          slot[t]
      ) |=> (slot_stage_r[$past(
          slot[t]
      )] == SW'(t)))
      else $error("ita_obs_trace: record of stage %0d not noted at its slot", t);
    end
  end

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
        // LOST_BUSY: no record waits for room (R1 takes every record), so none is lost.
        fix_rdata[ST_LOST_BUSY_LSB+:CW] = '0;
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
  a_r1_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(r1_n_r) == 32'($countones(r1_vld_r)))
  else $error("ita_obs_trace: record count of the cycle differs from its records");
  a_stop_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) full_r && !clr_go |-> (n_we == '0))
  else $error("ita_obs_trace: record written in stop mode with every slot written");
  a_irq_pend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) irq_pend_r < {PW{1'b1}} - PW'(NS))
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
  // offered by a tap while EN is 1 is in R1, written, or counted in LOST_FULL (so LOST_BUSY,
  // which reads 0, is right). Checked while no status counter can have saturated.
`ifndef SYNTHESIS
  int unsigned chk_taken;
  int unsigned chk_written;
  int unsigned chk_lost;
  int unsigned chk_held;
  bit          chk_on;

  assign chk_held = 32'($countones(r1_vld_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_taken   <= 0;
      chk_written <= 0;
      chk_lost    <= 0;
      chk_on      <= 1'b1;
    end else begin
      // A clear restarts the counts with the records of R1 at that cycle, which are written
      // or lost after the clear (as the status counters count them).
      if (clr_go) begin
        chk_taken   <= chk_held + 32'($countones(tap_vld));
        chk_written <= 32'(n_we);
        chk_lost    <= 32'(n_lf);
      end else begin
        chk_taken   <= chk_taken + 32'($countones(tap_vld));
        chk_written <= chk_written + 32'(n_we);
        chk_lost    <= chk_lost + 32'(n_lf);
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
      (32'(written_r) == chk_written) && (32'(lost_full_r) == chk_lost))
  else $error("ita_obs_trace: status counts differ from the records written and lost");
`endif

endmodule : ita_obs_trace
