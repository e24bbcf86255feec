// ita_em: exact-match engine (MAC/VLAN table): two hash tables of 4-way buckets and a CAM.
//
// Function: one destination and one source lookup per cycle (i_lkp_vld with both keys), each
// searching hash table 0, hash table 1 and the overflow CAM; result priority hash 0, then
// hash 1, then the CAM (lowest way or slot first). A source hit with i_lkp_learn sets the hit
// bit of the entry found. Table access (TBL_EM_BUCKET0/1, TBL_EM_CAM) and the maintenance
// ports (for the learning and aging engines, which this release does not have) share one
// write path (never blocked by lookups) and one read path (idle read slots of copy 0, claimed
// by o_ta_stall after ita_em_access's WAIT_CLAIM cycles). An init sweep after reset clears
// every entry and hit bit, then o_init_done rises.
// Latency: EM_LATENCY = 4 cycles, fixed: lookup presented in cycle t, o_res_vld in t+4.
// Stages: H (t) hash, R (t+1) RAM read, C (t+2) forwarding and compare, S (t+3) select.
// Ordering: a lookup presented in cycle t sees every write executed in cycle t+2 or earlier
// (a table-access write executes the cycle after its request pulse, a maintenance write in
// the cycle it is taken) and no later one. No stall: lookups are never refused; none may be
// presented before o_init_done.
module ita_em
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_em_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Lookups from the resolver (both keys of a packet in one cycle)
    input  logic                      i_lkp_vld,
    input  em_key_t                   i_lkp_dkey,
    input  em_key_t                   i_lkp_skey,
    input  logic                      i_lkp_learn,     // source hit sets the hit bit
    // Results, EM_LATENCY cycles after the lookup
    output logic                      o_res_vld,
    output em_result_t                o_res_dst,
    output em_result_t                o_res_src,
    // Table-access bus
    input  ta_req_t                   i_ta_req,
    output ta_rsp_t                   o_ta_rsp,
    output logic                      o_ta_stall,      // pulse: leave one lookup slot idle
    // Maintenance write (learning, aging): entry of a table, index {bucket, way} or slot
    input  logic                      i_mnt_wr_vld,
    output logic                      o_mnt_wr_rdy,
    input  em_tbl_e                   i_mnt_wr_tbl,
    input  logic       [EM_LOC_W-1:0] i_mnt_wr_idx,
    input  em_entry_t                 i_mnt_wr_entry,
    // Maintenance read: entry and hit bit, two cycles after it is taken
    input  logic                      i_mnt_rd_vld,
    output logic                      o_mnt_rd_rdy,
    input  em_tbl_e                   i_mnt_rd_tbl,
    input  logic       [EM_LOC_W-1:0] i_mnt_rd_idx,
    output logic                      o_mnt_rd_vld,
    output em_entry_t                 o_mnt_rd_entry,
    output logic                      o_mnt_rd_hit,
    // Maintenance hit-bit write (aging clears, learning sets)
    input  logic                      i_mnt_hit_vld,
    output logic                      o_mnt_hit_rdy,
    input  em_tbl_e                   i_mnt_hit_tbl,
    input  logic       [EM_LOC_W-1:0] i_mnt_hit_idx,
    input  logic                      i_mnt_hit_val,
    // Init sweep finished
    output logic                      o_init_done
);

  localparam int unsigned BW = bucket_w(CFG);
  localparam int unsigned IW = entry_idx_w(CFG);
  localparam int unsigned SW = slot_w(CFG);
  localparam int unsigned BUCKET_ENTRIES = EM_WAYS * CFG.MAC_BUCKETS;
  localparam int unsigned INIT_N = (BUCKET_ENTRIES > CFG.MAC_CAM) ? BUCKET_ENTRIES : CFG.MAC_CAM;
  localparam int unsigned INIT_W = idx_w(INIT_N);
  localparam int unsigned NTBL = 2;

  if (!cfg_check(CFG) || CFG.MAC_WAYS != EM_WAYS || IW > EM_LOC_W) begin : g_cfg_error
    $error("ita_em: configuration fails cfg_check, or buckets are not 4-way, or too many");
  end
  if (EM_LATENCY != 4) begin : g_lat_error
    $error("ita_em: ita_pkg::EM_LATENCY must equal this pipeline's 4 cycles");
  end

  // -----------------------------------------------------------------------------------------
  // Init sweep: one entry index {bucket, way} of both tables, its hit bits and one CAM slot
  // per cycle
  // -----------------------------------------------------------------------------------------
  logic              init_busy_r;
  logic              init_done_r;
  logic [INIT_W-1:0] init_cnt_r;
  logic              init_last;

  assign init_last = (init_cnt_r == INIT_W'(INIT_N - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_busy_r <= 1'b1;
      init_done_r <= 1'b0;
      init_cnt_r  <= '0;
    end else if (init_busy_r) begin
      init_busy_r <= !init_last;
      init_done_r <= init_last;
      init_cnt_r  <= init_cnt_r + INIT_W'(1);
    end
  end

  assign o_init_done = init_done_r;

  // -----------------------------------------------------------------------------------------
  // Lookup pipeline control and keys
  // -----------------------------------------------------------------------------------------
  logic    r_vld_r;
  logic    c_vld_r;
  logic    s_vld_r;
  logic    r_learn_r;
  logic    c_learn_r;
  logic    s_learn_r;
  em_key_t dkey_r_r;
  em_key_t skey_r_r;
  em_key_t dkey_c_r;
  em_key_t skey_c_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_vld_r   <= 1'b0;
      c_vld_r   <= 1'b0;
      s_vld_r   <= 1'b0;
      r_learn_r <= 1'b0;
      c_learn_r <= 1'b0;
      s_learn_r <= 1'b0;
    end else begin
      r_vld_r   <= i_lkp_vld;
      c_vld_r   <= r_vld_r;
      s_vld_r   <= c_vld_r;
      r_learn_r <= i_lkp_vld && i_lkp_learn;
      c_learn_r <= r_learn_r;
      s_learn_r <= c_learn_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_lkp_vld) begin
      dkey_r_r <= i_lkp_dkey;
      skey_r_r <= i_lkp_skey;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_vld_r) begin
      dkey_c_r <= dkey_r_r;
      skey_c_r <= skey_r_r;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Access engine: table access and maintenance
  // -----------------------------------------------------------------------------------------
  logic                     acc_wr_vld;
  em_tbl_e                  acc_wr_tbl;
  logic      [EM_LOC_W-1:0] acc_wr_idx;
  em_entry_t                acc_wr_entry;
  logic                     acc_rd_vld;
  em_tbl_e                  acc_rd_tbl;
  logic      [EM_LOC_W-1:0] acc_rd_idx;
  em_tbl_e                  rdq_tbl;
  logic      [EM_LOC_W-1:0] rdq_idx;
  em_entry_t                rdq_entry;
  logic                     rdq_hit;

  ita_em_access #(
      .CFG(CFG)
  ) u_access (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_init_done   (init_done_r),
      .i_ta_req      (i_ta_req),
      .o_ta_rsp      (o_ta_rsp),
      .o_ta_stall    (o_ta_stall),
      .i_mnt_wr_vld  (i_mnt_wr_vld),
      .o_mnt_wr_rdy  (o_mnt_wr_rdy),
      .i_mnt_wr_tbl  (i_mnt_wr_tbl),
      .i_mnt_wr_idx  (i_mnt_wr_idx),
      .i_mnt_wr_entry(i_mnt_wr_entry),
      .i_mnt_rd_vld  (i_mnt_rd_vld),
      .o_mnt_rd_rdy  (o_mnt_rd_rdy),
      .i_mnt_rd_tbl  (i_mnt_rd_tbl),
      .i_mnt_rd_idx  (i_mnt_rd_idx),
      .o_mnt_rd_vld  (o_mnt_rd_vld),
      .o_mnt_rd_entry(o_mnt_rd_entry),
      .o_mnt_rd_hit  (o_mnt_rd_hit),
      .i_slot_free   (!r_vld_r),
      .o_wr_vld      (acc_wr_vld),
      .o_wr_tbl      (acc_wr_tbl),
      .o_wr_idx      (acc_wr_idx),
      .o_wr_entry    (acc_wr_entry),
      .o_rd_vld      (acc_rd_vld),
      .o_rd_tbl      (acc_rd_tbl),
      .o_rd_idx      (acc_rd_idx),
      .o_rdq_tbl     (rdq_tbl),
      .o_rdq_idx     (rdq_idx),
      .i_rdq_entry   (rdq_entry),
      .i_rdq_hit     (rdq_hit)
  );

  // -----------------------------------------------------------------------------------------
  // Write execution: the init sweep, else the access engine's write
  // -----------------------------------------------------------------------------------------
  logic                     tw_vld    [NTBL];
  logic      [      BW-1:0] tw_bucket;
  logic      [EM_WAY_W-1:0] tw_way;
  em_entry_t                tw_entry;
  logic                     cw_vld;
  logic      [      SW-1:0] cw_slot;
  logic      [EM_LOC_W-1:0] init_idx;

  assign init_idx = EM_LOC_W'(init_cnt_r);

  always_comb begin
    for (int t = 0; t < NTBL; t++) begin
      tw_vld[t] = init_busy_r ? (32'(init_cnt_r) < BUCKET_ENTRIES) :
                  (acc_wr_vld && acc_wr_tbl == em_tbl_e'(t));
    end
    tw_bucket = init_busy_r ? init_idx[IW-1:EM_WAY_W] : acc_wr_idx[IW-1:EM_WAY_W];
    tw_way = init_busy_r ? init_idx[EM_WAY_W-1:0] : acc_wr_idx[EM_WAY_W-1:0];
    tw_entry = init_busy_r ? '0 : acc_wr_entry;
    cw_vld = init_busy_r ? (32'(init_cnt_r) < CFG.MAC_CAM) : (acc_wr_vld && acc_wr_tbl == EMT_CAM);
    cw_slot = init_busy_r ? init_idx[SW-1:0] : acc_wr_idx[SW-1:0];
  end

  // -----------------------------------------------------------------------------------------
  // Hash tables and CAM
  // -----------------------------------------------------------------------------------------
  em_tbl_res_t          t_dres    [NTBL];
  em_tbl_res_t          t_sres    [NTBL];
  logic        [BW-1:0] t_dbucket [NTBL];
  logic        [BW-1:0] t_sbucket [NTBL];
  em_entry_t            t_mrd_ways[NTBL] [EM_WAYS];
  logic                 t_mrd_hit [NTBL];
  logic                 hit_we    [NTBL];
  logic        [IW-1:0] hit_waddr [NTBL];
  logic                 hit_wdata [NTBL];

  for (genvar t = 0; t < NTBL; t++) begin : g_tbl
    ita_em_table #(
        .CFG(CFG),
        .TBL(t)
    ) u_table (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_h_vld       (i_lkp_vld),
        .i_dkey        (i_lkp_dkey),
        .i_skey        (i_lkp_skey),
        .i_r_vld       (r_vld_r),
        .i_c_vld       (c_vld_r),
        .i_dkey_c      (dkey_c_r),
        .i_skey_c      (skey_c_r),
        .i_wr_vld      (tw_vld[t]),
        .i_wr_bucket   (tw_bucket),
        .i_wr_way      (tw_way),
        .i_wr_entry    (tw_entry),
        .i_mrd_re      (acc_rd_vld && acc_rd_tbl == em_tbl_e'(t)),
        .i_mrd_bucket  (acc_rd_idx[IW-1:EM_WAY_W]),
        .i_mrd_hit_addr(acc_rd_idx[IW-1:0]),
        .o_mrd_ways    (t_mrd_ways[t]),
        .o_mrd_hit     (t_mrd_hit[t]),
        .i_hit_we      (hit_we[t]),
        .i_hit_waddr   (hit_waddr[t]),
        .i_hit_wdata   (hit_wdata[t]),
        .o_dres        (t_dres[t]),
        .o_sres        (t_sres[t]),
        .o_dbucket_s   (t_dbucket[t]),
        .o_sbucket_s   (t_sbucket[t])
    );
  end

  em_tbl_res_t          c_dres;
  em_tbl_res_t          c_sres;
  logic        [SW-1:0] c_dslot;
  logic        [SW-1:0] c_sslot;
  em_entry_t            c_rd_entry;
  logic                 c_rd_hit;
  logic                 cam_hit_set;
  logic                 cam_hit_mwe;

  ita_em_cam #(
      .CFG(CFG)
  ) u_cam (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_c_vld    (c_vld_r),
      .i_dkey_c   (dkey_c_r),
      .i_skey_c   (skey_c_r),
      .i_wr_vld   (cw_vld),
      .i_wr_slot  (cw_slot),
      .i_wr_entry (tw_entry),
      .i_rd_slot  (acc_rd_idx[SW-1:0]),
      .o_rd_entry (c_rd_entry),
      .o_rd_hit   (c_rd_hit),
      .i_hit_set  (cam_hit_set),
      .i_hit_mwe  (cam_hit_mwe),
      .i_hit_mslot(i_mnt_hit_idx[SW-1:0]),
      .i_hit_mval (i_mnt_hit_val),
      .o_dres     (c_dres),
      .o_sres     (c_sres),
      .o_dslot_s  (c_dslot),
      .o_sslot_s  (c_sslot)
  );

  // A CAM read samples the slots in the cycle it is served, like a RAM read, so that every
  // read sees the writes executed before that cycle and none of the same cycle.
  em_entry_t cam_rd_entry_r;
  logic      cam_rd_hit_r;

  always_ff @(posedge i_clk) begin
    if (acc_rd_vld && acc_rd_tbl == EMT_CAM) begin
      cam_rd_entry_r <= c_rd_entry;
      cam_rd_hit_r   <= c_rd_hit;
    end
  end

  // Read data of the access in its data cycle.
  always_comb begin
    case (rdq_tbl)
      EMT_HASH0: begin
        rdq_entry = t_mrd_ways[0][rdq_idx[EM_WAY_W-1:0]];
        rdq_hit   = t_mrd_hit[0];
      end
      EMT_HASH1: begin
        rdq_entry = t_mrd_ways[1][rdq_idx[EM_WAY_W-1:0]];
        rdq_hit   = t_mrd_hit[1];
      end
      default: begin
        rdq_entry = cam_rd_entry_r;
        rdq_hit   = cam_rd_hit_r;
      end
    endcase
  end

  // -----------------------------------------------------------------------------------------
  // Stage S: select hash 0, hash 1, CAM; hit-bit set of the source entry found
  // -----------------------------------------------------------------------------------------
  // The CAM result's way field is not used (a CAM hit is located by its slot).
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic em_result_t select_res(em_tbl_res_t r0, em_tbl_res_t r1, em_tbl_res_t rc,
                                            logic [BW-1:0] b0, logic [BW-1:0] b1,
                                            logic [SW-1:0] slot);
    em_result_t res;
    res = '0;
    if (r0.hit) begin
      res.hit       = 1'b1;
      res.dest      = r0.dest;
      res.is_static = r0.is_static;
      res.where     = EMT_HASH0;
      res.loc       = EM_LOC_W'({b0, r0.way});
    end else if (r1.hit) begin
      res.hit       = 1'b1;
      res.dest      = r1.dest;
      res.is_static = r1.is_static;
      res.where     = EMT_HASH1;
      res.loc       = EM_LOC_W'({b1, r1.way});
    end else if (rc.hit) begin
      res.hit       = 1'b1;
      res.dest      = rc.dest;
      res.is_static = rc.is_static;
      res.where     = EMT_CAM;
      res.loc       = EM_LOC_W'(slot);
    end
    return res;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  em_result_t dres_s;
  em_result_t sres_s;
  logic       set_vld;  // a source hit sets a hit bit this cycle

  always_comb begin
    dres_s = select_res(t_dres[0], t_dres[1], c_dres, t_dbucket[0], t_dbucket[1], c_dslot);
    sres_s = select_res(t_sres[0], t_sres[1], c_sres, t_sbucket[0], t_sbucket[1], c_sslot);
    set_vld = s_vld_r && s_learn_r && sres_s.hit;
    cam_hit_set = set_vld && (sres_s.where == EMT_CAM);
  end

  // Hit-bit write port per table: init sweep, else lookup set, else maintenance write.
  logic mnt_hit_go;

  assign o_mnt_hit_rdy = init_done_r && !set_vld;
  assign mnt_hit_go    = i_mnt_hit_vld && o_mnt_hit_rdy;
  assign cam_hit_mwe   = mnt_hit_go && (i_mnt_hit_tbl == EMT_CAM);

  always_comb begin
    for (int t = 0; t < NTBL; t++) begin
      if (init_busy_r) begin
        hit_we[t]    = 32'(init_cnt_r) < BUCKET_ENTRIES;
        hit_waddr[t] = init_idx[IW-1:0];
        hit_wdata[t] = 1'b0;
      end else if (set_vld && sres_s.where == em_tbl_e'(t)) begin
        hit_we[t]    = 1'b1;
        hit_waddr[t] = sres_s.loc[IW-1:0];
        hit_wdata[t] = 1'b1;
      end else begin
        hit_we[t]    = mnt_hit_go && (i_mnt_hit_tbl == em_tbl_e'(t));
        hit_waddr[t] = i_mnt_hit_idx[IW-1:0];
        hit_wdata[t] = i_mnt_hit_val;
      end
    end
  end

  // Index bits above an entry index or a slot index are zero for every access in range.
  logic unused_idx_bits;
  assign unused_idx_bits = ^{acc_wr_idx, acc_rd_idx, rdq_idx, init_idx};

  // -----------------------------------------------------------------------------------------
  // Output registers
  // -----------------------------------------------------------------------------------------
  logic       res_vld_r;
  em_result_t res_dst_r;
  em_result_t res_src_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_vld_r <= 1'b0;
    end else begin
      res_vld_r <= s_vld_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s_vld_r) begin
      res_dst_r <= dres_s;
      res_src_r <= sres_s;
    end
  end

  assign o_res_vld = res_vld_r;
  assign o_res_dst = res_dst_r;
  assign o_res_src = res_src_r;

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  a_lookup_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lkp_vld |-> init_done_r)
  else $error("ita_em: lookup presented before the init sweep finished");

  a_fixed_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lkp_vld |-> ##(EM_LATENCY) o_res_vld)
  else $error("ita_em: result not EM_LATENCY cycles after its lookup");

  a_no_spurious_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_res_vld |-> $past(
      i_lkp_vld, EM_LATENCY
  ))
  else $error("ita_em: result without a lookup");

  a_mnt_hit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   mnt_hit_go |-> ((i_mnt_hit_tbl == EMT_CAM) ? (32'(i_mnt_hit_idx) < CFG.MAC_CAM)
                   : ((i_mnt_hit_tbl != 2'd3) && (32'(i_mnt_hit_idx) < BUCKET_ENTRIES))))
  else $error("ita_em: maintenance hit-bit write index out of range");

  a_no_access_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   init_busy_r |-> !acc_wr_vld && !acc_rd_vld && !mnt_hit_go)
  else $error("ita_em: access served during the init sweep");

endmodule : ita_em
