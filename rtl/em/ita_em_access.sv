// ita_em_access: table access, configuration table and slot claims of the exact-match engine.
//
// Function: captures table-access requests for TBL_EM_BUCKET0/1, TBL_EM_CAM, TBL_EM_LEARNQ and
// TBL_EM_CFG (a newer request replaces a held one), checks the index and, for an entry write of
// a valid entry, the destination; executes entry writes when no maintenance slot is at stage S
// or in its write cycle (i_blk), merges the maintenance slots' entry writes into the one write
// path, serves a bucket read in a cycle whose lane 0 read is free (i_slot_free: no lookup or
// slot at stage R) and no maintenance entry write executes, CAM, learn-queue (pops the head)
// and configuration accesses at once. Holds the configuration (TBL_EM_CFG). A bucket read or a
// maintenance slot (i_op_wait) that has waited WAIT_CLAIM cycles raises o_ta_stall for one
// cycle, and again every further WAIT_CLAIM cycles, until it is served.
// Latency: request pulse in cycle a, served in a+1 at the earliest (after init); every
// response (write acknowledge, error, read data) two cycles after the access is served, so
// responses never overlap. A configuration write takes effect in its serve cycle.
// Handshakes: o_ta_busy while a request is held (no maintenance slot is issued then).
module ita_em_access
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_em_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE,
    // Cycles a read or a maintenance slot waits before it claims a slot
    localparam int unsigned WAIT_CLAIM = TA_CLAIM_WAIT
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_init_done,
    // Table-access bus
    input  ta_req_t                   i_ta_req,
    output ta_rsp_t                   o_ta_rsp,
    output logic                      o_ta_stall,
    output logic                      o_ta_busy,
    // Configuration and status
    output em_cfg_t                   o_cfg,
    input  logic       [        15:0] i_age_sweeps,
    // Learn queue: head, fill, pop by a TBL_EM_LEARNQ read
    input  logic                      i_lq_vld,
    input  em_lq_ent_t                i_lq_head,
    input  logic       [         7:0] i_lq_fill,
    output logic                      o_lq_pop,
    // Maintenance slots: entry write (stage W), write hold, slot wanted
    input  logic                      i_mw_vld,
    input  em_tbl_e                   i_mw_tbl,
    input  logic       [EM_LOC_W-1:0] i_mw_idx,
    input  em_entry_t                 i_mw_entry,
    input  logic                      i_blk,
    input  logic                      i_op_wait,
    // Read slot of lane 0 free this cycle (no lookup or slot at stage R)
    input  logic                      i_slot_free,
    // Entry write executed this cycle
    output logic                      o_wr_vld,
    output em_tbl_e                   o_wr_tbl,
    output logic       [EM_LOC_W-1:0] o_wr_idx,
    output em_entry_t                 o_wr_entry,
    // Entry read fired this cycle; the read in its data cycle and its data
    output logic                      o_rd_vld,
    output em_tbl_e                   o_rd_tbl,
    output logic       [EM_LOC_W-1:0] o_rd_idx,
    // A bucket read that may fire in the next cycle (the held request after this cycle's
    // capture), for the read addresses registered at the RAM banks
    output logic                      o_rd_nxt_vld,
    output em_tbl_e                   o_rd_nxt_tbl,
    output logic       [EM_LOC_W-1:0] o_rd_nxt_idx,
    output em_tbl_e                   o_rdq_tbl,
    output logic       [EM_LOC_W-1:0] o_rdq_idx,
    input  em_entry_t                 i_rdq_entry,
    input  logic                      i_rdq_hit
);

  localparam int unsigned BUCKET_ENTRIES = EM_WAYS * CFG.MAC_BUCKETS;
  localparam int unsigned CNT_W = $clog2(WAIT_CLAIM);

  // Response kind carried through the two-cycle response pipeline.
  typedef enum logic [2:0] {
    RSP_NONE  = 3'd0,
    RSP_ACK   = 3'd1,  // write done
    RSP_ERR   = 3'd2,  // index out of range, destination invalid or access refused
    RSP_RDATA = 3'd3,  // entry read data of the read fired with it
    RSP_WORD  = 3'd4   // learn-queue or configuration word captured when served
  } rsp_kind_e;

  // Target of a request.
  typedef enum logic [1:0] {
    TGT_ENTRY = 2'd0,  // bucket way or CAM slot
    TGT_LQ    = 2'd1,  // learn queue
    TGT_CFG   = 2'd2   // configuration
  } tgt_e;

  // -----------------------------------------------------------------------------------------
  // Capture of a table-access request
  // -----------------------------------------------------------------------------------------
  logic     own;
  tgt_e     req_tgt;
  em_tbl_e  req_tbl;
  logic     req_err;
  em_dest_t req_dest;  // destination and valid bit of an entry write
  logic     req_valid;

  always_comb begin
    own = i_ta_req.vld && (i_ta_req.table_id inside {TBL_EM_BUCKET0, TBL_EM_BUCKET1, TBL_EM_CAM,
                                                      TBL_EM_LEARNQ, TBL_EM_CFG});
    req_tgt = (i_ta_req.table_id == TBL_EM_LEARNQ) ? TGT_LQ :
              (i_ta_req.table_id == TBL_EM_CFG) ? TGT_CFG : TGT_ENTRY;
    req_tbl = (i_ta_req.table_id == TBL_EM_BUCKET0) ? EMT_HASH0 :
              (i_ta_req.table_id == TBL_EM_BUCKET1) ? EMT_HASH1 : EMT_CAM;
    req_dest = em_dest_t'(i_ta_req.wdata[$bits(em_dest_t)-1:0]);
    req_valid = i_ta_req.wdata[EM_ENTRY_W-1];
    case (req_tgt)
      TGT_LQ: begin
        req_err = (i_ta_req.index != '0) || i_ta_req.wr;
      end
      TGT_CFG: begin
        req_err = (i_ta_req.index != '0) || (i_ta_req.wr &&
            i_ta_req.wdata[EMC_LEARN_MODE_LSB+:2] == EML_RESERVED);
      end
      default: begin
        if (req_tbl == EMT_CAM) begin
          req_err = 32'(i_ta_req.index) >= CFG.MAC_CAM;
        end else begin
          req_err = 32'(i_ta_req.index) >= BUCKET_ENTRIES;
        end
        if (i_ta_req.wr && req_valid && !dest_ok(CFG, req_dest)) begin
          req_err = 1'b1;
        end
      end
    endcase
  end

  logic                    ta_vld_r;
  logic                    ta_vld_nxt;
  logic    [ TA_TAG_W-1:0] ta_tag_r;
  logic                    ta_wr_r;
  logic                    ta_err_r;
  tgt_e                    ta_tgt_r;
  em_tbl_e                 ta_tbl_r;
  logic    [ EM_LOC_W-1:0] ta_idx_r;
  logic    [TA_DATA_W-1:0] ta_wdata_r;

  always_ff @(posedge i_clk) begin
    if (own) begin
      ta_tag_r   <= i_ta_req.tag;
      ta_wr_r    <= i_ta_req.wr;
      ta_err_r   <= req_err;
      ta_tgt_r   <= req_tgt;
      ta_tbl_r   <= req_tbl;
      ta_idx_r   <= i_ta_req.index[EM_LOC_W-1:0];
      ta_wdata_r <= i_ta_req.wdata;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Service: errors at once; entry writes when not held; CAM, learn-queue and configuration
  // accesses at once; bucket reads in a free slot
  // -----------------------------------------------------------------------------------------
  logic ta_go;  // the held request is not an error and may proceed (after init)
  logic ta_serve;  // the held request is served this cycle
  logic ta_wr_go;  // entry write executed
  logic ta_rd_go;  // entry read fired
  logic ta_rd_wait;  // entry read waiting for a free slot

  always_comb begin
    ta_go = ta_vld_r && i_init_done && !ta_err_r;
    ta_wr_go = ta_go && ta_wr_r && (ta_tgt_r == TGT_ENTRY) && !i_blk;
    // A bucket read fires in a free slot without a maintenance entry write in its cycle, so
    // that it reads the table as every write up to the cycle before left it.
    ta_rd_go = ta_go && !ta_wr_r && (ta_tgt_r == TGT_ENTRY) &&
               ((ta_tbl_r == EMT_CAM) || (i_slot_free && !i_mw_vld));
    ta_serve = ta_vld_r && i_init_done &&
               (ta_err_r || (ta_tgt_r != TGT_ENTRY) || ta_wr_go || ta_rd_go);
    ta_rd_wait = ta_vld_r && !ta_wr_r && !ta_serve;
    ta_vld_nxt = own || (ta_vld_r && !ta_serve);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ta_vld_r <= 1'b0;
    end else begin
      ta_vld_r <= ta_vld_nxt;
    end
  end

  // The request held in the next cycle: a new one replaces the held one.
  always_comb begin
    if (own) begin
      o_rd_nxt_vld = !i_ta_req.wr && (req_tgt == TGT_ENTRY) && (req_tbl != EMT_CAM) && !req_err;
      o_rd_nxt_tbl = req_tbl;
      o_rd_nxt_idx = i_ta_req.index[EM_LOC_W-1:0];
    end else begin
      o_rd_nxt_vld = ta_rd_wait && (ta_tgt_r == TGT_ENTRY) && (ta_tbl_r != EMT_CAM) && !ta_err_r;
      o_rd_nxt_tbl = ta_tbl_r;
      o_rd_nxt_idx = ta_idx_r;
    end
  end

  assign o_ta_busy = ta_vld_r;
  assign o_lq_pop  = ta_go && (ta_tgt_r == TGT_LQ) && i_lq_vld;

  always_comb begin
    o_wr_vld   = ta_wr_go || i_mw_vld;
    o_wr_tbl   = ta_wr_go ? ta_tbl_r : i_mw_tbl;
    o_wr_idx   = ta_wr_go ? ta_idx_r : i_mw_idx;
    o_wr_entry = ta_wr_go ? em_entry_t'(ta_wdata_r[EM_ENTRY_W-1:0]) : i_mw_entry;
    o_rd_vld   = ta_rd_go;
    o_rd_tbl   = ta_tbl_r;
    o_rd_idx   = ta_idx_r;
  end

  // -----------------------------------------------------------------------------------------
  // Configuration (TBL_EM_CFG): control state, reset to learning and aging off
  // -----------------------------------------------------------------------------------------
  em_cfg_t cfg_r;
  logic    cfg_wr;

  assign cfg_wr = ta_go && ta_wr_r && (ta_tgt_r == TGT_CFG);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= '0;
    end else if (cfg_wr) begin
      cfg_r.learn_mode <= em_learn_mode_e'(ta_wdata_r[EMC_LEARN_MODE_LSB+:2]);
      cfg_r.age_en     <= ta_wdata_r[EMC_AGE_EN_BIT];
      cfg_r.age_ntf_en <= ta_wdata_r[EMC_AGE_NTF_BIT];
      cfg_r.learn_gap  <= ta_wdata_r[EMC_LEARN_GAP_LSB+:16];
      cfg_r.age_period <= ta_wdata_r[EMC_AGE_PERIOD_LSB+:32];
      cfg_r.ntf_level  <= ta_wdata_r[EMC_NTF_LEVEL_LSB+:8];
    end
  end

  assign o_cfg = cfg_r;

  // Word of a learn-queue or configuration read, captured in its serve cycle.
  logic [TA_DATA_W-1:0] word_nxt;

  always_comb begin
    word_nxt = '0;
    if (ta_tgt_r == TGT_LQ) begin
      if (i_lq_vld) begin
        word_nxt[EM_LQ_ENT_W-1:0] = i_lq_head;
        word_nxt[EMQ_VALID_BIT]   = 1'b1;
      end
      word_nxt[EMQ_FILL_LSB+:8] = i_lq_fill;
    end else begin
      word_nxt[EMC_LEARN_MODE_LSB+:2]  = cfg_r.learn_mode;
      word_nxt[EMC_AGE_EN_BIT]         = cfg_r.age_en;
      word_nxt[EMC_AGE_NTF_BIT]        = cfg_r.age_ntf_en;
      word_nxt[EMC_LEARN_GAP_LSB+:16]  = cfg_r.learn_gap;
      word_nxt[EMC_AGE_PERIOD_LSB+:32] = cfg_r.age_period;
      word_nxt[EMC_NTF_LEVEL_LSB+:8]   = cfg_r.ntf_level;
      word_nxt[EMC_LQ_FILL_LSB+:8]     = i_lq_fill;
      word_nxt[EMC_AGE_SWEEPS_LSB+:16] = i_age_sweeps;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Slot claim: a bucket read or a maintenance slot waiting WAIT_CLAIM cycles requests a stall
  // -----------------------------------------------------------------------------------------
  logic             waiting;
  logic [CNT_W-1:0] wait_cnt_r;
  logic             stall_r;

  assign waiting = i_init_done && (ta_rd_wait || i_op_wait);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_cnt_r <= '0;
      stall_r    <= 1'b0;
    end else begin
      wait_cnt_r <= waiting ? wait_cnt_r + CNT_W'(1) : '0;
      stall_r    <= waiting && (wait_cnt_r == CNT_W'(WAIT_CLAIM - 1));
    end
  end

  assign o_ta_stall = stall_r;

  // -----------------------------------------------------------------------------------------
  // Response pipeline: stage 1 (data cycle of a read), stage 2 (registered response)
  // -----------------------------------------------------------------------------------------
  rsp_kind_e                 p1_kind_r;
  logic      [ TA_TAG_W-1:0] p1_tag_r;
  em_tbl_e                   p1_tbl_r;
  logic      [ EM_LOC_W-1:0] p1_idx_r;
  logic      [TA_DATA_W-1:0] p1_word_r;
  rsp_kind_e                 p1_kind_nxt;

  always_comb begin
    p1_kind_nxt = RSP_NONE;
    if (ta_serve) begin
      if (ta_err_r) begin
        p1_kind_nxt = RSP_ERR;
      end else if (ta_wr_r) begin
        p1_kind_nxt = RSP_ACK;
      end else if (ta_tgt_r == TGT_ENTRY) begin
        p1_kind_nxt = RSP_RDATA;
      end else begin
        p1_kind_nxt = RSP_WORD;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_kind_r <= RSP_NONE;
    end else begin
      p1_kind_r <= p1_kind_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ta_serve) begin
      p1_tag_r  <= ta_tag_r;
      p1_word_r <= word_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_rd_vld) begin
      p1_tbl_r <= o_rd_tbl;
      p1_idx_r <= o_rd_idx;
    end
  end

  assign o_rdq_tbl = p1_tbl_r;
  assign o_rdq_idx = p1_idx_r;

  // Entry read data word in the table-access layout.
  logic [TA_DATA_W-1:0] rdata_word;

  always_comb begin
    rdata_word                 = '0;
    rdata_word[EM_ENTRY_W-1:0] = i_rdq_entry;
    rdata_word[EM_TA_HIT_BIT]  = i_rdq_hit;
  end

  ta_rsp_t rsp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r.vld <= 1'b0;
    end else begin
      rsp_r.vld <= (p1_kind_r != RSP_NONE);
    end
  end

  always_ff @(posedge i_clk) begin
    if (p1_kind_r != RSP_NONE) begin
      rsp_r.tag <= p1_tag_r;
      rsp_r.err <= (p1_kind_r == RSP_ERR);
      rsp_r.rdata <= (p1_kind_r == RSP_RDATA) ? rdata_word :
                     (p1_kind_r == RSP_WORD) ? p1_word_r : '0;
    end
  end

  // The bus is driven to zero except in the response cycle (the top ORs every unit's).
  assign o_ta_rsp = rsp_r.vld ? rsp_r : '0;

  // Read-and-clear applies to counters only; an EM table read never clears.
  logic unused_clr;
  assign unused_clr = i_ta_req.clr;

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ta_wr_go && i_mw_vld))
  else $error("ita_em_access: table-access and maintenance entry write in one cycle");

  a_write_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ta_wr_go |-> !i_blk)
  else $error("ita_em_access: table-access entry write while a maintenance slot decides");

  a_mw_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mw_vld |-> i_blk)
  else $error("ita_em_access: maintenance entry write outside its slot's write cycle");

  a_read_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rd_vld && (o_rd_tbl != EMT_CAM) |-> i_slot_free && !i_mw_vld)
  else $error("ita_em_access: bucket read fired without a free slot or with an entry write");

endmodule : ita_em_access
