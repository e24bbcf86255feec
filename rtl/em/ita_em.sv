// ita_em: exact-match engine (MAC/VLAN table): two hash tables of 4-way buckets and a CAM,
// with hardware learning and aging.
//
// Function: one destination and one source lookup per cycle (i_lkp_vld with both keys), each
// searching hash table 0, hash table 1 and the overflow CAM; result priority hash 0, then
// hash 1, then the CAM (lowest way or slot first). A source hit with i_lkp_learn sets the hit
// bit of the entry found; a source miss or move with i_lkp_learn makes a learn event
// (ita_em_learn queues it). Maintenance slots (ita_em_mnt: learn re-checks and aging visits)
// run through the same pipeline in cycles without a lookup. Table access (ita_em_access) and
// the slots share one write path; table-access reads use idle read slots of lane 0; waits are
// ended by o_ta_stall claims. An init sweep clears every entry and hit bit after reset.
// Latency: EM_LATENCY = 4 cycles, fixed: lookup presented in cycle t, o_res_vld in t+4;
// maintenance events and interrupt pulses in t+5 for a slot or lookup of cycle t.
// Stages: H (t) hash, R (t+1) RAM read, C (t+2) forwarding and compare, S (t+3) select and
// slot decision, W (t+4) slot entry write.
// Ordering: a lookup or slot presented in cycle t sees every write executed in cycle t+2 or
// earlier and no later one. No stall: lookups are never refused; none may be presented
// before o_init_done.
module ita_em
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_em_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    // Lookups from the resolver (both keys of a packet in one cycle)
    input  logic       i_lkp_vld,
    input  em_key_t    i_lkp_dkey,
    input  em_key_t    i_lkp_skey,
    input  logic       i_lkp_learn,       // hit-bit set and learn events
    input  port_t      i_lkp_port,        // ingress port of the frame
    // Results, EM_LATENCY cycles after the lookup
    output logic       o_res_vld,
    output em_result_t o_res_dst,
    output em_result_t o_res_src,
    // Table-access bus
    input  ta_req_t    i_ta_req,
    output ta_rsp_t    o_ta_rsp,
    output logic       o_ta_stall,        // pulse: leave one lookup slot idle
    // Maintenance events (evt_bus_t.em) and interrupt event pulses
    output cnt_evt_t   o_evt_em,
    output logic       o_irq_learn_fail,
    output logic       o_irq_learn_ntf,
    output logic       o_irq_age_out,
    // Init sweep finished
    output logic       o_init_done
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
  // Lookup pipeline control and keys. r/c/s_vld_r: a lookup at stage R/C/S; op_*: a
  // maintenance slot (ita_em_mnt); any_*: either, which drives the tables' stage registers.
  // Lane 0 (the destination lane) carries a slot's key.
  // -----------------------------------------------------------------------------------------
  logic    r_vld_r;
  logic    c_vld_r;
  logic    s_vld_r;
  logic    r_learn_r;
  logic    c_learn_r;
  logic    s_learn_r;
  port_t   port_r_r;
  port_t   port_c_r;
  port_t   port_s_r;
  em_key_t dkey_r_r;
  em_key_t skey_r_r;
  em_key_t dkey_c_r;
  em_key_t skey_c_r;
  em_key_t dkey_s_r;
  em_key_t skey_s_r;
  logic    op_h;
  logic    op_r;
  logic    op_c;
  logic    op_s;
  logic    any_h;
  logic    any_r;
  logic    any_c;
  em_key_t op_key_h;
  em_key_t key0_h;  // lane-0 key at stage H: the lookup's destination key or the slot's key

  assign any_h  = i_lkp_vld || op_h;
  assign any_r  = r_vld_r || op_r;
  assign any_c  = c_vld_r || op_c;
  assign key0_h = i_lkp_vld ? i_lkp_dkey : op_key_h;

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
    if (any_h) begin
      dkey_r_r <= key0_h;
      skey_r_r <= i_lkp_skey;
      port_r_r <= i_lkp_port;
    end
  end

  always_ff @(posedge i_clk) begin
    if (any_r) begin
      dkey_c_r <= dkey_r_r;
      skey_c_r <= skey_r_r;
      port_c_r <= port_r_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (any_c) begin
      dkey_s_r <= dkey_c_r;
      skey_s_r <= skey_c_r;
      port_s_r <= port_c_r;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Access engine: table access, configuration, slot claims
  // -----------------------------------------------------------------------------------------
  logic                      acc_wr_vld;
  em_tbl_e                   acc_wr_tbl;
  logic       [EM_LOC_W-1:0] acc_wr_idx;
  em_entry_t                 acc_wr_entry;
  logic                      acc_rd_vld;
  em_tbl_e                   acc_rd_tbl;
  logic       [EM_LOC_W-1:0] acc_rd_idx;
  logic                      acc_rd_nxt_vld;
  em_tbl_e                   acc_rd_nxt_tbl;
  logic       [EM_LOC_W-1:0] acc_rd_nxt_idx;
  em_tbl_e                   rdq_tbl;
  logic       [EM_LOC_W-1:0] rdq_idx;
  em_entry_t                 rdq_entry;
  logic                      rdq_hit;
  em_cfg_t                   cfg;
  logic                      ta_busy;
  logic       [        15:0] age_sweeps;
  logic                      lq_vld;
  em_lq_ent_t                lq_head;
  logic       [         7:0] lq_fill;
  logic                      lq_pop_ta;
  logic                      lq_pop_op;
  logic                      mw_vld;
  em_tbl_e                   mw_tbl;
  logic       [EM_LOC_W-1:0] mw_idx;
  em_entry_t                 mw_entry;
  logic                      mnt_blk;
  logic                      mnt_wait;

  ita_em_access #(
      .CFG(CFG)
  ) u_access (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_init_done (init_done_r),
      .i_ta_req    (i_ta_req),
      .o_ta_rsp    (o_ta_rsp),
      .o_ta_stall  (o_ta_stall),
      .o_ta_busy   (ta_busy),
      .o_cfg       (cfg),
      .i_age_sweeps(age_sweeps),
      .i_lq_vld    (lq_vld),
      .i_lq_head   (lq_head),
      .i_lq_fill   (lq_fill),
      .o_lq_pop    (lq_pop_ta),
      .i_mw_vld    (mw_vld),
      .i_mw_tbl    (mw_tbl),
      .i_mw_idx    (mw_idx),
      .i_mw_entry  (mw_entry),
      .i_blk       (mnt_blk),
      .i_op_wait   (mnt_wait),
      .i_slot_free (!any_r),
      .o_wr_vld    (acc_wr_vld),
      .o_wr_tbl    (acc_wr_tbl),
      .o_wr_idx    (acc_wr_idx),
      .o_wr_entry  (acc_wr_entry),
      .o_rd_vld    (acc_rd_vld),
      .o_rd_tbl    (acc_rd_tbl),
      .o_rd_idx    (acc_rd_idx),
      .o_rd_nxt_vld(acc_rd_nxt_vld),
      .o_rd_nxt_tbl(acc_rd_nxt_tbl),
      .o_rd_nxt_idx(acc_rd_nxt_idx),
      .o_rdq_tbl   (rdq_tbl),
      .o_rdq_idx   (rdq_idx),
      .i_rdq_entry (rdq_entry),
      .i_rdq_hit   (rdq_hit)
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
  em_tbl_res_t                t_dres    [NTBL];
  em_tbl_res_t                t_sres    [NTBL];
  logic        [      BW-1:0] t_dbucket [NTBL];
  logic        [      BW-1:0] t_sbucket [NTBL];
  em_entry_t                  t_mrd_ways[NTBL] [EM_WAYS];
  logic                       t_mrd_hit [NTBL];
  em_free_t                   t_free    [NTBL];
  em_age_st_t                 t_age     [NTBL];
  logic                       hit_we    [NTBL];
  logic        [      IW-1:0] hit_waddr [NTBL];
  logic                       hit_wdata [NTBL];
  logic                       op_age_h;
  logic        [      BW-1:0] op_bkt_h;
  logic                       op_age_c;
  logic        [EM_WAY_W-1:0] op_way_c;
  logic        [      SW-1:0] op_slot_s;

  for (genvar t = 0; t < NTBL; t++) begin : g_tbl
    ita_em_table #(
        .CFG(CFG),
        .TBL(t)
    ) u_table (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_h_vld         (any_h),
        .i_dkey          (key0_h),
        .i_skey          (i_lkp_skey),
        .i_h_bkt_sel     (op_age_h),
        .i_h_bkt         (op_bkt_h),
        .i_op_r          (op_r),
        .i_age_c         (op_age_c),
        .i_age_way_c     (op_way_c),
        .i_r_vld         (any_r),
        .i_c_vld         (any_c),
        .i_dkey_c        (dkey_c_r),
        .i_skey_c        (skey_c_r),
        .i_wr_vld        (tw_vld[t]),
        .i_wr_bucket     (tw_bucket),
        .i_wr_way        (tw_way),
        .i_wr_entry      (tw_entry),
        .i_mrd_nxt       (acc_rd_nxt_vld && acc_rd_nxt_tbl == em_tbl_e'(t)),
        .i_mrd_nxt_bucket(acc_rd_nxt_idx[IW-1:EM_WAY_W]),
        .i_mrd_re        (acc_rd_vld && acc_rd_tbl == em_tbl_e'(t)),
        .i_mrd_bucket    (acc_rd_idx[IW-1:EM_WAY_W]),
        .i_mrd_hit_addr  (acc_rd_idx[IW-1:0]),
        .o_mrd_ways      (t_mrd_ways[t]),
        .o_mrd_hit       (t_mrd_hit[t]),
        .i_hit_we        (hit_we[t]),
        .i_hit_init      (init_busy_r),
        .i_hit_waddr     (hit_waddr[t]),
        .i_hit_wdata     (hit_wdata[t]),
        .o_dres          (t_dres[t]),
        .o_sres          (t_sres[t]),
        .o_dbucket_s     (t_dbucket[t]),
        .o_sbucket_s     (t_sbucket[t]),
        .o_free_s        (t_free[t]),
        .o_age_s         (t_age[t])
    );
  end

  em_tbl_res_t          c_dres;
  em_tbl_res_t          c_sres;
  logic        [SW-1:0] c_dslot;
  logic        [SW-1:0] c_sslot;
  em_entry_t            c_rd_entry;
  logic                 c_rd_hit;
  logic                 c_free_vld;
  logic        [SW-1:0] c_free_slot;
  em_age_st_t           c_age;
  logic                 cam_hit_set;
  logic                 cam_hw_vld;
  logic        [SW-1:0] cam_hw_slot;
  logic                 cam_hw_data;

  ita_em_cam #(
      .CFG(CFG)
  ) u_cam (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_c_vld      (any_c),
      .i_dkey_c     (dkey_c_r),
      .i_skey_c     (skey_c_r),
      .i_wr_vld     (cw_vld),
      .i_wr_slot    (cw_slot),
      .i_wr_entry   (tw_entry),
      .i_rd_slot    (acc_rd_idx[SW-1:0]),
      .o_rd_entry   (c_rd_entry),
      .o_rd_hit     (c_rd_hit),
      .i_hit_set    (cam_hit_set),
      .i_hit_mwe    (cam_hw_vld),
      .i_hit_mslot  (cam_hw_slot),
      .i_hit_mval   (cam_hw_data),
      .o_dres       (c_dres),
      .o_sres       (c_sres),
      .o_dslot_s    (c_dslot),
      .o_sslot_s    (c_sslot),
      .o_free_vld_s (c_free_vld),
      .o_free_slot_s(c_free_slot),
      .i_age_slot   (op_slot_s),
      .o_age_s      (c_age)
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
      res.mirror    = r0.mirror;
      res.copy_cpu  = r0.copy_cpu;
      res.where     = EMT_HASH0;
      res.loc       = EM_LOC_W'({b0, r0.way});
    end else if (r1.hit) begin
      res.hit       = 1'b1;
      res.dest      = r1.dest;
      res.is_static = r1.is_static;
      res.mirror    = r1.mirror;
      res.copy_cpu  = r1.copy_cpu;
      res.where     = EMT_HASH1;
      res.loc       = EM_LOC_W'({b1, r1.way});
    end else if (rc.hit) begin
      res.hit       = 1'b1;
      res.dest      = rc.dest;
      res.is_static = rc.is_static;
      res.mirror    = rc.mirror;
      res.copy_cpu  = rc.copy_cpu;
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

  // Hit-bit write port per table: init sweep, else lookup set, else the maintenance slot's
  // write (stage S holds either a lookup or a slot, so the last two never meet).
  logic          mnt_hw_vld  [NTBL];
  logic [IW-1:0] mnt_hw_addr;
  logic          mnt_hw_data;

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
        hit_we[t]    = mnt_hw_vld[t];
        hit_waddr[t] = mnt_hw_addr;
        hit_wdata[t] = mnt_hw_data;
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Learn events (stage S) and the learn queue
  // -----------------------------------------------------------------------------------------
  // A source miss, or a source hit on a dynamic entry with another destination than the
  // ingress port, with learning enabled and a unicast source address.
  em_dest_t   port_dest_s;
  logic       lrn_evt_s;
  logic       lrn_vld_r;
  em_lq_ent_t lrn_r;
  logic       lq_qfull;

  always_comb begin
    port_dest_s = '0;
    port_dest_s.kind = EMD_PORT;
    port_dest_s.index = GROUP_W'(port_s_r);
    lrn_evt_s = s_vld_r && s_learn_r && (cfg.learn_mode != EML_OFF) && !skey_s_r.mac[40] &&
                (!sres_s.hit || (!sres_s.is_static && sres_s.dest != port_dest_s));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lrn_vld_r <= 1'b0;
    end else begin
      lrn_vld_r <= lrn_evt_s;
    end
  end

  always_ff @(posedge i_clk) begin
    if (lrn_evt_s) begin
      lrn_r.key  <= skey_s_r;
      lrn_r.port <= port_s_r;
      lrn_r.move <= sres_s.hit;
    end
  end

  ita_em_learn #(
      .CFG(CFG)
  ) u_learn (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_mode     (cfg.learn_mode),
      .i_gap      (cfg.learn_gap),
      .i_ntf_level(cfg.ntf_level),
      .i_evt_vld  (lrn_vld_r && (cfg.learn_mode != EML_OFF)),
      .i_evt      (lrn_r),
      .o_head_vld (lq_vld),
      .o_head     (lq_head),
      .i_pop      (lq_pop_ta || lq_pop_op),
      .o_fill     (lq_fill),
      .o_qfull    (lq_qfull),
      .o_irq_ntf  (o_irq_learn_ntf)
  );

  // -----------------------------------------------------------------------------------------
  // Maintenance slots: learn engine and aging sweeper
  // -----------------------------------------------------------------------------------------
  em_free_t          s_free[NTBL];
  logic     [BW-1:0] s_bkt [NTBL];

  assign s_free[0] = t_free[0];
  assign s_free[1] = t_free[1];
  assign s_bkt[0]  = t_dbucket[0];
  assign s_bkt[1]  = t_dbucket[1];

  ita_em_mnt #(
      .CFG(CFG)
  ) u_mnt (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init_done      (init_done_r),
      .i_learn_mode     (cfg.learn_mode),
      .i_age_en         (cfg.age_en),
      .i_age_ntf_en     (cfg.age_ntf_en),
      .i_age_period     (cfg.age_period),
      .i_lq_vld         (lq_vld),
      .i_lq_key         (lq_head.key),
      .i_lq_port        (lq_head.port),
      .o_lq_pop         (lq_pop_op),
      .i_lkp_vld        (i_lkp_vld),
      .i_ta_busy        (ta_busy),
      .o_wait           (mnt_wait),
      .o_op_h           (op_h),
      .o_key_h          (op_key_h),
      .o_age_h          (op_age_h),
      .o_bkt_h          (op_bkt_h),
      .o_op_r           (op_r),
      .o_op_c           (op_c),
      .o_op_s           (op_s),
      .o_age_c          (op_age_c),
      .o_age_way_c      (op_way_c),
      .o_age_slot_s     (op_slot_s),
      .i_res_s          (dres_s),
      .i_key_s          (dkey_s_r),
      .i_free_s         (s_free),
      .i_bkt_s          (s_bkt),
      .i_cam_free_vld_s (c_free_vld),
      .i_cam_free_slot_s(c_free_slot),
      .i_age_s          (t_age),
      .i_cam_age_s      (c_age),
      .o_hw_vld         (mnt_hw_vld),
      .o_hw_addr        (mnt_hw_addr),
      .o_hw_data        (mnt_hw_data),
      .o_cam_hw_vld     (cam_hw_vld),
      .o_cam_hw_slot    (cam_hw_slot),
      .o_cam_hw_data    (cam_hw_data),
      .o_mw_vld         (mw_vld),
      .o_mw_tbl         (mw_tbl),
      .o_mw_idx         (mw_idx),
      .o_mw_entry       (mw_entry),
      .o_blk            (mnt_blk),
      .i_qfull          (lq_qfull),
      .o_evt            (o_evt_em),
      .o_irq_learn_fail (o_irq_learn_fail),
      .o_irq_age_out    (o_irq_age_out),
      .o_age_sweeps     (age_sweeps)
  );

  // Index bits above an entry index or a slot index are zero for every access in range.
  logic unused_idx_bits;
  assign unused_idx_bits = ^{acc_wr_idx, acc_rd_idx, acc_rd_nxt_idx, rdq_idx, init_idx};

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

  a_slot_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(i_lkp_vld && op_h) && !(r_vld_r && op_r) && !(c_vld_r && op_c) &&
                   !(s_vld_r && op_s))
  else $error("ita_em: a lookup and a maintenance slot in one pipeline stage");

  a_hit_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(set_vld && (mnt_hw_vld[0] || mnt_hw_vld[1] || cam_hw_vld)))
  else $error("ita_em: lookup hit-bit set and maintenance hit-bit write in one cycle");

  a_no_access_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   init_busy_r |-> !acc_wr_vld && !acc_rd_vld && !op_h)
  else $error("ita_em: access or maintenance slot during the init sweep");

endmodule : ita_em
