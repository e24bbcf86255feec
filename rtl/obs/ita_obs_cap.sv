// ita_obs_cap: capture buffer of the observability unit.
//
// Function: records the first 128 bytes and the metadata of every frame that matches a
// trigger word (match and mask over parsed fields and the decision). Trigger evaluation in
// ita_obs_cap_match (parse side at the parse result, decision side at the buffer manager's
// join), frame ring, record slots and RAMs in ita_obs_cap_store (bytes from the buffer
// manager's realigned cell words). Here: control, status and trigger registers
// (TBL_OBS_CAP_CFG), the commit of each matching frame at J1 (one-shot or wrap, counts of
// frames not recorded), the
// counter freeze request, the interrupt pulse, and the table access of TBL_OBS_CAP_CFG,
// TBL_OBS_CAP_META and TBL_OBS_CAP_BYTES. Specification chapter "Observability unit",
// capture buffer.
// Latency: a table access is answered in cycle 3 after its request (error answers too); a
// write of TBL_OBS_CAP_CFG takes effect in cycle 1. o_snap_req in J1 (the cycle after the
// join); o_irq one cycle later.
// Handshakes: none; one frame per cycle on every path, nothing stalls.
module ita_obs_cap
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_obs_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // Parse results (PRS to RSV)
    input  logic                           i_res_vld,
    input  parse_result_t                  i_res,
    // Capture tap of the buffer manager and its data word
    input  cap_tap_t                       i_tap,
    input  logic          [CFG.CORE_W-1:0] i_tap_data,
    // Table-access bus (clr is ignored by the capture tables)
    /* verilator lint_off UNUSEDSIGNAL */
    input  ta_req_t                        i_ta_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output ta_rsp_t                        o_ta_rsp,
    // Counter freeze: snapshot request pulse
    output logic                           o_snap_req,
    // Interrupt event pulse (IRQ_OBS_CAPTURE)
    output logic                           o_irq
);

  localparam int unsigned NE = CFG.CAPTURE;
  localparam int unsigned EW = idx_w(NE);
  localparam int unsigned NT = cap_trig_words(CFG);
  localparam int unsigned NS = cap_spare(CFG);
  localparam int unsigned RIW = (EW + CAP_CHUNK_W > CAP_CFG_IDX_W) ? EW + CAP_CHUNK_W :
      CAP_CFG_IDX_W;

  localparam bit SIZES_OK = (NE >= 2) && ((NE & (NE - 1)) == 0) && (NE <= (1 << 16)) &&
      (CAP_E_TRIG + CAP_PARTS * NT <= (1 << CAP_CFG_IDX_W)) && (EW + CAP_CHUNK_W <= TA_INDEX_W);

  if (!cfg_check(CFG) || !SIZES_OK) begin : g_cfg_error
    $error("ita_obs_cap: capture configuration not supported");
  end

  // -----------------------------------------------------------------------------------------
  // Request decode (cycle 0) and its register (cycle 1)
  // -----------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    K_CFG   = 2'd0,
    K_META  = 2'd1,
    K_BYTES = 2'd2
  } kind_e;

  logic                      own;
  logic                      ok;  // index in range and the access allowed
  kind_e                     kind;
  logic  [CAP_CFG_IDX_W-1:0] cidx;

  assign cidx = i_ta_req.index[CAP_CFG_IDX_W-1:0];

  always_comb begin : p_decode
    own  = 1'b0;
    ok   = 1'b0;
    kind = K_CFG;
    case (i_ta_req.table_id)
      TBL_OBS_CAP_CFG: begin
        own = 1'b1;
        if (i_ta_req.index[TA_INDEX_W-1:CAP_CFG_IDX_W] == '0) begin
          if (32'(cidx) == CAP_E_CTRL) ok = 1'b1;
          else if (32'(cidx) == CAP_E_STATUS || 32'(cidx) == CAP_E_CAPS) ok = !i_ta_req.wr;
          else ok = (32'(cidx) >= CAP_E_TRIG) && (32'(cidx) < CAP_E_TRIG + CAP_PARTS * NT);
        end
      end
      TBL_OBS_CAP_META: begin
        own  = 1'b1;
        kind = K_META;
        ok   = !i_ta_req.wr && (i_ta_req.index[TA_INDEX_W-1:EW] == '0);
      end
      TBL_OBS_CAP_BYTES: begin
        own  = 1'b1;
        kind = K_BYTES;
        ok   = !i_ta_req.wr && (i_ta_req.index[TA_INDEX_W-1:EW+CAP_CHUNK_W] == '0);
      end
      default: ;
    endcase
  end

  logic                  r1_vld_r;
  logic                  r1_ok_r;
  kind_e                 r1_kind_r;
  logic                  r1_wr_r;
  logic  [ TA_TAG_W-1:0] r1_tag_r;
  logic  [      RIW-1:0] r1_idx_r;  // the index bits that the tables use
  logic  [TA_DATA_W-1:0] r1_wdata_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_vld_r <= 1'b0;
    end else begin
      r1_vld_r <= i_ta_req.vld && own;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ta_req.vld && own) begin
      r1_ok_r    <= ok;
      r1_kind_r  <= kind;
      r1_wr_r    <= i_ta_req.wr;
      r1_tag_r   <= i_ta_req.tag;
      r1_idx_r   <= i_ta_req.index[RIW-1:0];
      r1_wdata_r <= i_ta_req.wdata;
    end
  end

  logic                     cfg_wr;  // cycle 1: a write of TBL_OBS_CAP_CFG
  logic [CAP_CFG_IDX_W-1:0] r1_cidx;
  logic                     clear;  // cycle 1: CLEAR written

  assign r1_cidx = r1_idx_r[CAP_CFG_IDX_W-1:0];
  assign cfg_wr  = r1_vld_r && r1_ok_r && r1_wr_r && (r1_kind_r == K_CFG);
  assign clear   = cfg_wr && (32'(r1_cidx) == CAP_E_CTRL) && r1_wdata_r[CAP_CLEAR_BIT];

  // -----------------------------------------------------------------------------------------
  // Control and trigger registers
  // -----------------------------------------------------------------------------------------
  logic               en_r;
  logic               wrap_r;
  logic               freeze_r;
  logic      [NT-1:0] wen_r;
  cap_trig_t [NT-1:0] trig_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      en_r     <= 1'b0;
      wrap_r   <= 1'b0;
      freeze_r <= 1'b0;
      wen_r    <= '0;
    end else if (cfg_wr && (32'(r1_cidx) == CAP_E_CTRL)) begin
      en_r     <= r1_wdata_r[CAP_EN_BIT];
      wrap_r   <= r1_wdata_r[CAP_WRAP_BIT];
      freeze_r <= r1_wdata_r[CAP_FREEZE_BIT];
      wen_r    <= r1_wdata_r[CAP_WEN_LSB+:NT];
    end
  end

  // Trigger word w, part p at entry CAP_E_TRIG + 8 w + p.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trig_r <= '0;
    end else if (cfg_wr && (32'(r1_cidx) >= CAP_E_TRIG)) begin
      for (int unsigned w = 0; w < NT; w++) begin
        if (32'(r1_cidx) / CAP_PARTS == CAP_E_TRIG / CAP_PARTS + w) begin
          case (cap_part_e'(r1_cidx[2:0]))
            CAP_P_SM_VAL:  trig_r[w].sm_val <= r1_wdata_r[CAP_SMALL_W-1:0];
            CAP_P_SM_MSK:  trig_r[w].sm_msk <= r1_wdata_r[CAP_SMALL_W-1:0];
            CAP_P_MAC_VAL: trig_r[w].mac_val <= r1_wdata_r[CAP_MAC_W-1:0];
            CAP_P_MAC_MSK: trig_r[w].mac_msk <= r1_wdata_r[CAP_MAC_W-1:0];
            CAP_P_IPS_VAL: trig_r[w].ips_val <= r1_wdata_r;
            CAP_P_IPS_MSK: trig_r[w].ips_msk <= r1_wdata_r;
            CAP_P_IPD_VAL: trig_r[w].ipd_val <= r1_wdata_r;
            default:       trig_r[w].ipd_msk <= r1_wdata_r;
          endcase
        end
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Trigger evaluation and record storage
  // -----------------------------------------------------------------------------------------
  logic                         p_vld;
  logic      [          NT-1:0] p_match;
  port_t                        p_port;
  logic      [CAP_TS_CHK_W-1:0] p_ts;
  logic                         j_vld;
  logic      [          NT-1:0] j_dmatch;
  logic      [          NT-1:0] j_pmatch;
  port_t                        j_port;
  logic      [CAP_TS_CHK_W-1:0] j_ts;
  logic                         j_ready;
  logic      [          NT-1:0] j_words;
  // The record keeps every field of the join except the VLAN (a trigger field only).
  /* verilator lint_off UNUSEDSIGNAL */
  cap_join_t                    j;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         j_has_slot;

  ita_obs_cap_match #(
      .CFG(CFG)
  ) u_match (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_trig    (trig_r),
      .i_res_vld (i_res_vld),
      .i_res     (i_res),
      .i_tap     (i_tap),
      .o_p_vld   (p_vld),
      .o_p_match (p_match),
      .o_p_port  (p_port),
      .o_p_ts    (p_ts),
      .o_j_vld   (j_vld),
      .o_j_dmatch(j_dmatch),
      .o_j       (j)
  );

  // A frame's words: both halves of the compare match.
  assign j_words = j_pmatch & j_dmatch;

  // -----------------------------------------------------------------------------------------
  // J1: evaluation and commit
  // -----------------------------------------------------------------------------------------
  logic [       EW-1:0] wp_r;  // next entry
  logic                 wrapped_r;
  logic                 stopped_r;
  logic                 trig_seen_r;  // TRIGGERED
  logic [CAP_CNT_W-1:0] written_r;
  logic [CAP_CNT_W-1:0] matched_r;
  logic [CAP_SAT_W-1:0] norec_full_r;
  logic [CAP_SAT_W-1:0] norec_slot_r;

  logic                 hit;  // the joined frame matches an enabled word while EN
  logic                 commit;
  logic                 last_entry;  // the commit writes entry NE - 1
  logic [       EW-1:0] wp_next;
  logic [       NT-1:0] hit_words;

  // A CLEAR in the cycle of a join wins: that frame is not evaluated.
  assign hit_words  = j_words & wen_r;
  assign hit        = j_vld && en_r && !clear && (hit_words != '0);
  assign commit     = hit && !stopped_r && j_has_slot;
  assign last_entry = (32'(wp_r) == NE - 1);
  assign wp_next    = last_entry ? '0 : wp_r + EW'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      wp_r         <= '0;
      wrapped_r    <= 1'b0;
      stopped_r    <= 1'b0;
      trig_seen_r  <= 1'b0;
      written_r    <= '0;
      matched_r    <= '0;
      norec_full_r <= '0;
      norec_slot_r <= '0;
    end else if (hit) begin
      matched_r   <= matched_r + CAP_CNT_W'(1);
      trig_seen_r <= 1'b1;
      if (stopped_r) begin
        if (norec_full_r != '1) norec_full_r <= norec_full_r + CAP_SAT_W'(1);
      end else if (!j_has_slot) begin
        if (norec_slot_r != '1) norec_slot_r <= norec_slot_r + CAP_SAT_W'(1);
      end else begin
        wp_r      <= wp_next;
        written_r <= written_r + CAP_CNT_W'(1);
        if (last_entry && wrap_r) wrapped_r <= 1'b1;
        if (last_entry && !wrap_r) stopped_r <= 1'b1;
      end
    end
  end

  cap_meta_t meta;

  always_comb begin : p_meta
    meta          = '0;
    meta.valid    = 1'b1;
    meta.trace    = j.trace;
    meta.words    = 4'(hit_words);
    meta.trap     = j.trap;
    meta.drop     = j.drop;
    meta.group    = j.group;
    meta.dst_port = j.dst_port;
    meta.action   = j.action;
    meta.cap_len  = (32'(j.cnt_len) >= CAP_REC_B) ? 8'(CAP_REC_B) : 8'(j.cnt_len);
    meta.len      = j.len;
    meta.src_port = j.src_port;
    meta.seq      = matched_r[15:0];
    meta.trace_id = j.trace_id;
    meta.ts       = j.ts;
  end

  // Freeze on the first matching frame after a CLEAR; interrupt then and when one-shot stops.
  assign o_snap_req = hit && !trig_seen_r && freeze_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_irq <= 1'b0;
    end else begin
      o_irq <= (hit && !trig_seen_r) || (commit && last_entry && !wrap_r);
    end
  end

  // -----------------------------------------------------------------------------------------
  // Record storage and its reads (cycle 1 issue, cycle 2 data)
  // -----------------------------------------------------------------------------------------
  logic                          rd;
  cap_meta_t                     rd_meta;
  logic      [CAP_CHUNK_B*8-1:0] rd_chunk;
  logic      [           EW-1:0] rd_entry;

  assign rd       = r1_vld_r && r1_ok_r && (r1_kind_r != K_CFG);
  assign rd_entry = (r1_kind_r == K_META) ? r1_idx_r[EW-1:0] : r1_idx_r[CAP_CHUNK_W+:EW];

  ita_obs_cap_store #(
      .CFG(CFG)
  ) u_store (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_tap_wvld  (i_tap.wvld),
      .i_tap_wfirst(i_tap.wfirst),
      .i_tap_data  (i_tap_data),
      .i_p_vld     (p_vld),
      .i_p_match   (p_match),
      .i_p_port    (p_port),
      .i_p_ts      (p_ts),
      .i_j_vld     (j_vld),
      .o_j_pmatch  (j_pmatch),
      .o_j_port    (j_port),
      .o_j_ts      (j_ts),
      .o_j_has_slot(j_has_slot),
      .o_j_ready   (j_ready),
      .i_commit    (commit),
      .i_entry     (wp_r),
      .i_meta      (meta),
      .i_clear     (clear),
      .i_rd        (rd),
      .i_rd_entry  (rd_entry),
      .i_rd_chunk  (r1_idx_r[CAP_CHUNK_W-1:0]),
      .o_rd_meta   (rd_meta),
      .o_rd_chunk  (rd_chunk)
  );

  // -----------------------------------------------------------------------------------------
  // Answer: cycle 2 data, cycle 3 on o_ta_rsp
  // -----------------------------------------------------------------------------------------
  logic                      r2_vld_r;
  logic                      r2_ok_r;
  kind_e                     r2_kind_r;
  logic  [     TA_TAG_W-1:0] r2_tag_r;
  logic  [CAP_CFG_IDX_W-1:0] r2_cidx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r2_vld_r <= 1'b0;
    end else begin
      r2_vld_r <= r1_vld_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r1_vld_r) begin
      r2_ok_r   <= r1_ok_r;
      r2_kind_r <= r1_kind_r;
      r2_tag_r  <= r1_tag_r;
      r2_cidx_r <= r1_cidx;
    end
  end

  cap_status_t                 status;
  logic        [TA_DATA_W-1:0] cfg_rdata;

  always_comb begin : p_status
    status            = '0;
    status.norec_slot = norec_slot_r;
    status.norec_full = norec_full_r;
    status.matched    = matched_r;
    status.written    = written_r;
    status.armed      = en_r && !stopped_r;
    status.triggered  = trig_seen_r;
    status.stopped    = stopped_r;
    status.wrapped    = wrapped_r;
    status.wptr       = 16'(wp_r);
  end

  always_comb begin : p_cfg_rdata
    cfg_rdata = '0;
    if (32'(r2_cidx_r) == CAP_E_CTRL) begin
      cfg_rdata[CAP_EN_BIT]      = en_r;
      cfg_rdata[CAP_WRAP_BIT]    = wrap_r;
      cfg_rdata[CAP_FREEZE_BIT]  = freeze_r;
      cfg_rdata[CAP_WEN_LSB+:NT] = wen_r;
    end else if (32'(r2_cidx_r) == CAP_E_STATUS) begin
      cfg_rdata = status;
    end else if (32'(r2_cidx_r) == CAP_E_CAPS) begin
      cfg_rdata[15:0]  = 16'(NE);
      cfg_rdata[19:16] = 4'(NT);
      cfg_rdata[31:24] = 8'(NS);
    end else begin
      for (int unsigned w = 0; w < NT; w++) begin
        if (32'(r2_cidx_r) / CAP_PARTS == CAP_E_TRIG / CAP_PARTS + w) begin
          case (cap_part_e'(r2_cidx_r[2:0]))
            CAP_P_SM_VAL:  cfg_rdata = TA_DATA_W'(trig_r[w].sm_val);
            CAP_P_SM_MSK:  cfg_rdata = TA_DATA_W'(trig_r[w].sm_msk);
            CAP_P_MAC_VAL: cfg_rdata = TA_DATA_W'(trig_r[w].mac_val);
            CAP_P_MAC_MSK: cfg_rdata = TA_DATA_W'(trig_r[w].mac_msk);
            CAP_P_IPS_VAL: cfg_rdata = trig_r[w].ips_val;
            CAP_P_IPS_MSK: cfg_rdata = trig_r[w].ips_msk;
            CAP_P_IPD_VAL: cfg_rdata = trig_r[w].ipd_val;
            default:       cfg_rdata = trig_r[w].ipd_msk;
          endcase
        end
      end
    end
  end

  ta_rsp_t rsp_r;
  ta_rsp_t rsp_nxt;

  always_comb begin : p_rsp
    rsp_nxt     = '0;
    rsp_nxt.vld = r2_vld_r;
    rsp_nxt.tag = r2_vld_r ? r2_tag_r : '0;
    if (r2_vld_r && !r2_ok_r) begin
      rsp_nxt.err = 1'b1;
    end else if (r2_vld_r) begin
      case (r2_kind_r)
        K_META:  rsp_nxt.rdata = rd_meta;
        K_BYTES: rsp_nxt.rdata = TA_DATA_W'(rd_chunk);
        default: rsp_nxt.rdata = cfg_rdata;
      endcase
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
  // Alignment of the parse-side match with the joined descriptor: same port, same ingress
  // timestamp bits.
  a_join_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) j_vld && j_ready |->
      (j_port == j.src_port) && (j_ts == j.ts[CAP_TS_CHK_W-1:0]))
  else $error("ita_obs_cap: parse result and joined descriptor of different frames");
  // Every frame holds a record slot to its join (spare slots for every frame in flight), so
  // a matching frame is never without one: NOREC_SLOT stays 0.
  a_norec_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hit && !stopped_r |-> j_has_slot)
  else $error("ita_obs_cap: a matching frame without its record slot");
  a_commit_in_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |-> hit && j_has_slot)
  else $error("ita_obs_cap: commit without a matching frame and its slot");
  a_no_commit_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stopped_r |-> !commit)
  else $error("ita_obs_cap: commit while one-shot capture is stopped");
  a_wp_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wp_r) < NE)
  else $error("ita_obs_cap: write pointer out of range");
  a_rsp_zero_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_ta_rsp.vld |-> (o_ta_rsp == '0))
  else $error("ita_obs_cap: response bus not zero outside a response");
  // One record at a time per entry: a commit writes the entry at the write pointer, which
  // moves on in the same cycle; before wrap mode has wrapped, no entry is written twice
  // between clears (WRITTEN is below the entries at every commit).
  a_entry_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit && !wrapped_r |->
      (32'(written_r) < NE) && (32'(written_r) == 32'(wp_r)))
  else $error("ita_obs_cap: an entry written twice before the buffer wrapped");
  a_wp_moves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |=> (wp_r == $past(wp_next)))
  else $error("ita_obs_cap: write pointer did not move on after a commit");

endmodule : ita_obs_cap
