// ita_em_access: table access and maintenance ports of the exact-match engine.
//
// Function: captures table-access requests for TBL_EM_BUCKET0/1 and TBL_EM_CAM (a newer
// request replaces a held one), checks the index and, for a write of a valid entry, the
// destination; executes writes at once (the RAM write ports are never used by lookups) and
// reads in a free slot: a CAM read at once, a bucket read in a cycle whose read port of
// copy 0 is free (i_slot_free: no lookup at stage R). A read that has waited WAIT_CLAIM
// cycles raises o_ta_stall for one cycle, and again every further WAIT_CLAIM cycles, until it
// is served.
// The maintenance ports (learning and aging engines) share the write and read paths:
// a maintenance write is taken when no table-access write executes, a maintenance read when
// the slot is free and no table-access read takes it.
// Latency: request pulse in cycle a, write executed in a+1 (after init); every response (write
// acknowledge, error, read data) two cycles after the access is served, so responses never
// overlap. Maintenance read data two cycles after the read is taken.
module ita_em_access
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_em_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE,
    // Cycles a read waits before it claims a slot
    localparam int unsigned WAIT_CLAIM = TA_CLAIM_WAIT
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_init_done,
    // Table-access bus
    input  ta_req_t                  i_ta_req,
    output ta_rsp_t                  o_ta_rsp,
    output logic                     o_ta_stall,
    // Maintenance write port
    input  logic                     i_mnt_wr_vld,
    output logic                     o_mnt_wr_rdy,
    input  em_tbl_e                  i_mnt_wr_tbl,
    input  logic      [EM_LOC_W-1:0] i_mnt_wr_idx,
    input  em_entry_t                i_mnt_wr_entry,
    // Maintenance read port
    input  logic                     i_mnt_rd_vld,
    output logic                     o_mnt_rd_rdy,
    input  em_tbl_e                  i_mnt_rd_tbl,
    input  logic      [EM_LOC_W-1:0] i_mnt_rd_idx,
    output logic                     o_mnt_rd_vld,
    output em_entry_t                o_mnt_rd_entry,
    output logic                     o_mnt_rd_hit,
    // Read slot of copy 0 free this cycle (no lookup at stage R)
    input  logic                     i_slot_free,
    // Write executed this cycle
    output logic                     o_wr_vld,
    output em_tbl_e                  o_wr_tbl,
    output logic      [EM_LOC_W-1:0] o_wr_idx,
    output em_entry_t                o_wr_entry,
    // Read fired this cycle; the read in its data cycle and its data
    output logic                     o_rd_vld,
    output em_tbl_e                  o_rd_tbl,
    output logic      [EM_LOC_W-1:0] o_rd_idx,
    output em_tbl_e                  o_rdq_tbl,
    output logic      [EM_LOC_W-1:0] o_rdq_idx,
    input  em_entry_t                i_rdq_entry,
    input  logic                     i_rdq_hit
);

  localparam int unsigned BUCKET_ENTRIES = EM_WAYS * CFG.MAC_BUCKETS;
  localparam int unsigned CNT_W = $clog2(WAIT_CLAIM);

  // Response kind carried through the two-cycle response pipeline.
  typedef enum logic [1:0] {
    RSP_NONE  = 2'd0,
    RSP_ACK   = 2'd1,  // write done
    RSP_ERR   = 2'd2,  // index out of range or destination invalid
    RSP_RDATA = 2'd3   // read data of the read fired with it
  } rsp_kind_e;

  // -----------------------------------------------------------------------------------------
  // Capture of a table-access request
  // -----------------------------------------------------------------------------------------
  logic      own;
  em_tbl_e   req_tbl;
  logic      req_err;
  em_entry_t req_entry;

  always_comb begin
    own = i_ta_req.vld && (i_ta_req.table_id inside {TBL_EM_BUCKET0, TBL_EM_BUCKET1, TBL_EM_CAM});
    req_tbl = (i_ta_req.table_id == TBL_EM_BUCKET0) ? EMT_HASH0 :
              (i_ta_req.table_id == TBL_EM_BUCKET1) ? EMT_HASH1 : EMT_CAM;
    req_entry = i_ta_req.wdata[EM_ENTRY_W-1:0];
    if (req_tbl == EMT_CAM) begin
      req_err = 32'(i_ta_req.index) >= CFG.MAC_CAM;
    end else begin
      req_err = 32'(i_ta_req.index) >= BUCKET_ENTRIES;
    end
    if (i_ta_req.wr && req_entry.valid && !dest_ok(CFG, req_entry.dest)) begin
      req_err = 1'b1;
    end
  end

  logic                     ta_vld_r;
  logic                     ta_vld_nxt;
  logic      [TA_TAG_W-1:0] ta_tag_r;
  logic                     ta_wr_r;
  logic                     ta_err_r;
  em_tbl_e                  ta_tbl_r;
  logic      [EM_LOC_W-1:0] ta_idx_r;
  em_entry_t                ta_entry_r;

  always_ff @(posedge i_clk) begin
    if (own) begin
      ta_tag_r   <= i_ta_req.tag;
      ta_wr_r    <= i_ta_req.wr;
      ta_err_r   <= req_err;
      ta_tbl_r   <= req_tbl;
      ta_idx_r   <= i_ta_req.index[EM_LOC_W-1:0];
      ta_entry_r <= req_entry;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Service: errors and writes at once, CAM reads at once, bucket reads in a free slot
  // -----------------------------------------------------------------------------------------
  logic ta_serve;  // the held request is served this cycle
  logic ta_wr_go;
  logic ta_rd_go;
  logic ta_rd_wait;
  logic mnt_wr_go;
  logic mnt_rd_go;

  always_comb begin
    ta_wr_go = ta_vld_r && i_init_done && ta_wr_r && !ta_err_r;
    ta_rd_go   = ta_vld_r && i_init_done && !ta_wr_r && !ta_err_r &&
                 ((ta_tbl_r == EMT_CAM) || i_slot_free);
    ta_serve = ta_vld_r && i_init_done && (ta_err_r || ta_wr_r || ta_rd_go);
    ta_rd_wait = ta_vld_r && !ta_serve;
    ta_vld_nxt = own || (ta_vld_r && !ta_serve);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ta_vld_r <= 1'b0;
    end else begin
      ta_vld_r <= ta_vld_nxt;
    end
  end

  assign o_mnt_wr_rdy = i_init_done && !ta_wr_go;
  assign o_mnt_rd_rdy = i_init_done && i_slot_free && !ta_rd_go;
  assign mnt_wr_go    = i_mnt_wr_vld && o_mnt_wr_rdy;
  assign mnt_rd_go    = i_mnt_rd_vld && o_mnt_rd_rdy;

  always_comb begin
    o_wr_vld   = ta_wr_go || mnt_wr_go;
    o_wr_tbl   = ta_wr_go ? ta_tbl_r : i_mnt_wr_tbl;
    o_wr_idx   = ta_wr_go ? ta_idx_r : i_mnt_wr_idx;
    o_wr_entry = ta_wr_go ? ta_entry_r : i_mnt_wr_entry;
    o_rd_vld   = ta_rd_go || mnt_rd_go;
    o_rd_tbl   = ta_rd_go ? ta_tbl_r : i_mnt_rd_tbl;
    o_rd_idx   = ta_rd_go ? ta_idx_r : i_mnt_rd_idx;
  end

  // -----------------------------------------------------------------------------------------
  // Slot claim: a read (table access or maintenance) waiting WAIT_CLAIM cycles requests a stall
  // -----------------------------------------------------------------------------------------
  logic             waiting;
  logic [CNT_W-1:0] wait_cnt_r;
  logic             stall_r;

  assign waiting = i_init_done && (ta_rd_wait || (i_mnt_rd_vld && !o_mnt_rd_rdy));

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
  rsp_kind_e                p1_kind_r;
  logic                     p1_mnt_r;  // stage 1 holds a maintenance read
  logic      [TA_TAG_W-1:0] p1_tag_r;
  em_tbl_e                  p1_tbl_r;
  logic      [EM_LOC_W-1:0] p1_idx_r;
  rsp_kind_e                p1_kind_nxt;

  always_comb begin
    p1_kind_nxt = RSP_NONE;
    if (ta_serve) begin
      p1_kind_nxt = ta_err_r ? RSP_ERR : (ta_wr_r ? RSP_ACK : RSP_RDATA);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_kind_r <= RSP_NONE;
      p1_mnt_r  <= 1'b0;
    end else begin
      p1_kind_r <= p1_kind_nxt;
      p1_mnt_r  <= mnt_rd_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ta_serve) begin
      p1_tag_r <= ta_tag_r;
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

  // Read data word in the table-access layout.
  logic [TA_DATA_W-1:0] rdata_word;

  always_comb begin
    rdata_word                 = '0;
    rdata_word[EM_ENTRY_W-1:0] = i_rdq_entry;
    rdata_word[EM_TA_HIT_BIT]  = i_rdq_hit;
  end

  ta_rsp_t   rsp_r;
  logic      mrd_vld_r;
  em_entry_t mrd_entry_r;
  logic      mrd_hit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r.vld <= 1'b0;
      mrd_vld_r <= 1'b0;
    end else begin
      rsp_r.vld <= (p1_kind_r != RSP_NONE);
      mrd_vld_r <= p1_mnt_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p1_kind_r != RSP_NONE) begin
      rsp_r.tag   <= p1_tag_r;
      rsp_r.err   <= (p1_kind_r == RSP_ERR);
      rsp_r.rdata <= (p1_kind_r == RSP_RDATA) ? rdata_word : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p1_mnt_r) begin
      mrd_entry_r <= i_rdq_entry;
      mrd_hit_r   <= i_rdq_hit;
    end
  end

  // The bus is driven to zero except in the response cycle (the top ORs every unit's).
  assign o_ta_rsp       = rsp_r.vld ? rsp_r : '0;
  assign o_mnt_rd_vld   = mrd_vld_r;
  assign o_mnt_rd_entry = mrd_entry_r;
  assign o_mnt_rd_hit   = mrd_hit_r;

  // Read-and-clear applies to counters only; an EM table read never clears.
  logic unused_clr;
  assign unused_clr = i_ta_req.clr;

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ta_wr_go && mnt_wr_go))
  else $error("ita_em_access: table-access and maintenance write in one cycle");

  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ta_rd_go && mnt_rd_go))
  else $error("ita_em_access: table-access and maintenance read in one cycle");

  a_mnt_wr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   mnt_wr_go |-> ((i_mnt_wr_tbl == EMT_CAM) ? (32'(i_mnt_wr_idx) < CFG.MAC_CAM)
                   : ((i_mnt_wr_tbl != 2'd3) && (32'(i_mnt_wr_idx) < BUCKET_ENTRIES))))
  else $error("ita_em_access: maintenance write index out of range");

  a_mnt_wr_dest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   mnt_wr_go && i_mnt_wr_entry.valid |-> dest_ok(
      CFG, i_mnt_wr_entry.dest
  ))
  else $error("ita_em_access: maintenance write of an invalid destination");

  a_mnt_rd_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   mnt_rd_go |-> ((i_mnt_rd_tbl == EMT_CAM) ? (32'(i_mnt_rd_idx) < CFG.MAC_CAM)
                   : ((i_mnt_rd_tbl != 2'd3) && (32'(i_mnt_rd_idx) < BUCKET_ENTRIES))))
  else $error("ita_em_access: maintenance read index out of range");

  a_read_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rd_vld && (o_rd_tbl != EMT_CAM) |-> i_slot_free)
  else $error("ita_em_access: bucket read fired without a free slot");

endmodule : ita_em_access
