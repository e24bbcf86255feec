// ita_em_mnt: maintenance slots of the exact-match engine (learn engine and aging sweeper).
//
// Function: issues a maintenance slot into the lookup pipeline at stage H in a cycle without a
// lookup (never in two consecutive cycles, never while a table access of EM is held): a learn
// re-check of the learn-queue head (hardware mode; popped at issue) or an aging visit of the
// sweeper's next entry (due every AGE_PERIOD cycles); both waiting: they alternate. At stage S
// it decides from the pipeline's lane-0 results: learn duplicate, move, insert or failure;
// aging hit-bit clear or removal. Hit-bit writes go out at stage S, the entry write one cycle
// later (stage W); events and interrupt pulses one cycle after that.
// Latency: slot issued in cycle t: decision and hit-bit write t+3, entry write t+4, event t+5.
// Ordering: o_blk (a slot at stage S or W) holds table-access entry writes, so a slot's
// decision and its write form one read-modify-write; the next slot (t+2 or later) sees the
// write at its stage C by forwarding.
// Handshakes: o_lq_pop pops the learn-queue head in the issue cycle; o_wait requests a slot
// claim (the engine's claim counter raises o_ta_stall).
module ita_em_mnt
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_em_pkg::*;
#(
    parameter  cfg_t        CFG = CFG_EDGE,
    localparam int unsigned BW  = bucket_w(CFG),
    localparam int unsigned IW  = entry_idx_w(CFG),
    localparam int unsigned SW  = slot_w(CFG)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_init_done,
    // Configuration
    input  em_learn_mode_e                i_learn_mode,
    input  logic                          i_age_en,
    input  logic                          i_age_ntf_en,
    input  logic           [        31:0] i_age_period,
    // Learn-queue head
    input  logic                          i_lq_vld,
    input  em_key_t                       i_lq_key,
    input  port_t                         i_lq_port,
    output logic                          o_lq_pop,
    // Issue conditions at stage H
    input  logic                          i_lkp_vld,
    input  logic                          i_ta_busy,             // a table access of EM is held
    output logic                          o_wait,                // a slot is wanted and not issued
    // Slot in the pipeline: stage H, R, C, S valids and the aging visit's fields
    output logic                          o_op_h,
    output em_key_t                       o_key_h,               // lane-0 key of a learn re-check
    output logic                          o_age_h,               // lane 0 reads o_bkt_h
    output logic           [      BW-1:0] o_bkt_h,
    output logic                          o_op_r,
    output logic                          o_op_c,
    output logic                          o_op_s,
    output logic                          o_age_c,
    output logic           [EM_WAY_W-1:0] o_age_way_c,
    output logic           [      SW-1:0] o_age_slot_s,
    // Lane-0 results at stage S
    input  em_result_t                    i_res_s,               // key found (lookup priority)
    input  em_key_t                       i_key_s,
    input  em_free_t                      i_free_s         [2],
    input  logic           [      BW-1:0] i_bkt_s          [2],
    input  logic                          i_cam_free_vld_s,
    input  logic           [      SW-1:0] i_cam_free_slot_s,
    input  em_age_st_t                    i_age_s          [2],
    input  em_age_st_t                    i_cam_age_s,
    // Hit-bit writes at stage S
    output logic                          o_hw_vld         [2],
    output logic           [      IW-1:0] o_hw_addr,
    output logic                          o_hw_data,
    output logic                          o_cam_hw_vld,
    output logic           [      SW-1:0] o_cam_hw_slot,
    output logic                          o_cam_hw_data,
    // Entry write at stage W; o_blk holds table-access entry writes
    output logic                          o_mw_vld,
    output em_tbl_e                       o_mw_tbl,
    output logic           [EM_LOC_W-1:0] o_mw_idx,
    output em_entry_t                     o_mw_entry,
    output logic                          o_blk,
    // Events: the learn queue's drop pulse is merged in (never in a cycle with another)
    input  logic                          i_qfull,
    output cnt_evt_t                      o_evt,
    output logic                          o_irq_learn_fail,
    output logic                          o_irq_age_out,
    output logic           [        15:0] o_age_sweeps
);

  localparam int unsigned BUCKET_ENTRIES = EM_WAYS * CFG.MAC_BUCKETS;
  localparam int unsigned AXW = (IW > SW) ? IW : SW;  // sweeper index width

  // -----------------------------------------------------------------------------------------
  // Aging sweeper position and visit timer
  // -----------------------------------------------------------------------------------------
  em_tbl_e           swp_tbl_r;
  logic    [AXW-1:0] swp_idx_r;
  logic    [   31:0] swp_cnt_r;
  logic    [   15:0] swp_sweeps_r;
  logic              swp_last;
  logic              age_due;
  logic              learn_req;
  logic              grant_learn;
  logic              grant_age;
  logic              last_age_r;  // the last slot issued was an aging visit
  logic              op_r_r;

  assign swp_last  = (swp_tbl_r == EMT_CAM) ? (32'(swp_idx_r) == CFG.MAC_CAM - 1) :
                     (32'(swp_idx_r) == BUCKET_ENTRIES - 1);
  assign age_due = i_age_en && (swp_cnt_r == '0);
  assign learn_req = i_lq_vld && (i_learn_mode == EML_HW);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      swp_tbl_r    <= EMT_HASH0;
      swp_idx_r    <= '0;
      swp_sweeps_r <= '0;
    end else if (grant_age) begin
      swp_idx_r <= swp_last ? '0 : swp_idx_r + AXW'(1);
      if (swp_last) begin
        swp_tbl_r <= (swp_tbl_r == EMT_HASH0) ? EMT_HASH1 :
                     (swp_tbl_r == EMT_HASH1) ? EMT_CAM : EMT_HASH0;
      end
      if (swp_last && swp_tbl_r == EMT_CAM) begin
        swp_sweeps_r <= swp_sweeps_r + 16'd1;
      end
    end
  end

  // The timer is loaded at each visit; a visit is due when it has run down to zero.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      swp_cnt_r <= '0;
    end else if (grant_age) begin
      swp_cnt_r <= (i_age_period == '0) ? '0 : i_age_period - 32'd1;
    end else if (swp_cnt_r != '0) begin
      swp_cnt_r <= swp_cnt_r - 32'd1;
    end
  end

  assign o_age_sweeps = swp_sweeps_r;

  // -----------------------------------------------------------------------------------------
  // Issue at stage H
  // -----------------------------------------------------------------------------------------
  logic can_issue;

  always_comb begin
    can_issue   = i_init_done && !i_lkp_vld && !op_r_r && !i_ta_busy;
    grant_learn = can_issue && learn_req && (!age_due || last_age_r);
    grant_age   = can_issue && age_due && (!learn_req || !last_age_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_age_r <= 1'b0;
    end else if (grant_learn || grant_age) begin
      last_age_r <= grant_age;
    end
  end

  assign o_lq_pop = grant_learn;
  assign o_wait   = i_init_done && (learn_req || age_due) && !(grant_learn || grant_age);
  assign o_op_h   = grant_learn || grant_age;
  assign o_key_h  = i_lq_key;
  assign o_age_h  = grant_age;
  assign o_bkt_h  = swp_idx_r[IW-1:EM_WAY_W];

  // -----------------------------------------------------------------------------------------
  // Slot pipeline R, C, S: kind, learn port, aging target
  // -----------------------------------------------------------------------------------------
  logic              op_c_r;
  logic              op_s_r;
  em_op_e            kind_r_r;
  em_op_e            kind_c_r;
  em_op_e            kind_s_r;
  port_t             port_r_r;
  port_t             port_c_r;
  port_t             port_s_r;
  em_tbl_e           atbl_r_r;
  em_tbl_e           atbl_c_r;
  em_tbl_e           atbl_s_r;
  logic    [AXW-1:0] aidx_r_r;
  logic    [AXW-1:0] aidx_c_r;
  logic    [AXW-1:0] aidx_s_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_r_r <= 1'b0;
      op_c_r <= 1'b0;
      op_s_r <= 1'b0;
    end else begin
      op_r_r <= grant_learn || grant_age;
      op_c_r <= op_r_r;
      op_s_r <= op_c_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (grant_learn || grant_age) begin
      kind_r_r <= grant_age ? EMO_AGE : EMO_LEARN;
      port_r_r <= i_lq_port;
      atbl_r_r <= swp_tbl_r;
      aidx_r_r <= swp_idx_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (op_r_r) begin
      kind_c_r <= kind_r_r;
      port_c_r <= port_r_r;
      atbl_c_r <= atbl_r_r;
      aidx_c_r <= aidx_r_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (op_c_r) begin
      kind_s_r <= kind_c_r;
      port_s_r <= port_c_r;
      atbl_s_r <= atbl_c_r;
      aidx_s_r <= aidx_c_r;
    end
  end

  assign o_op_r       = op_r_r;
  assign o_op_c       = op_c_r;
  assign o_op_s       = op_s_r;
  assign o_age_c      = op_c_r && (kind_c_r == EMO_AGE);
  assign o_age_way_c  = aidx_c_r[EM_WAY_W-1:0];
  assign o_age_slot_s = aidx_s_r[SW-1:0];

  // -----------------------------------------------------------------------------------------
  // Stage S: learn decision
  // -----------------------------------------------------------------------------------------
  typedef enum logic [2:0] {
    DEC_NONE   = 3'd0,  // no write, no event (aging: invalid entry, static entry not hit)
    DEC_DUP    = 3'd1,  // learn: key present, nothing to change
    DEC_MOVE   = 3'd2,  // learn: port of a dynamic entry rewritten
    DEC_INSERT = 3'd3,  // learn: new entry
    DEC_FAIL   = 3'd4,  // learn: no free way or slot
    DEC_CLEAR  = 3'd5,  // aging: hit bit cleared
    DEC_REMOVE = 3'd6   // aging: dynamic entry removed
  } dec_e;

  em_dest_t                 new_dest;
  dec_e                     ldec;
  em_tbl_e                  ltbl;
  logic      [EM_LOC_W-1:0] lidx;
  em_entry_t                lentry;

  always_comb begin
    new_dest       = '0;
    new_dest.kind  = EMD_PORT;
    new_dest.index = GROUP_W'(port_s_r);
    lentry         = '0;
    lentry.valid   = 1'b1;
    lentry.key     = i_key_s;
    lentry.dest    = new_dest;
    ltbl           = EMT_HASH0;
    lidx           = '0;
    if (i_res_s.hit) begin
      ltbl            = em_tbl_e'(i_res_s.where);
      lidx            = i_res_s.loc;
      lentry.mirror   = i_res_s.mirror;
      lentry.copy_cpu = i_res_s.copy_cpu;
      ldec            = (i_res_s.is_static || i_res_s.dest == new_dest) ? DEC_DUP : DEC_MOVE;
    end else if (i_free_s[0].vld) begin
      ltbl = EMT_HASH0;
      lidx = EM_LOC_W'({i_bkt_s[0], i_free_s[0].way});
      ldec = DEC_INSERT;
    end else if (i_free_s[1].vld) begin
      ltbl = EMT_HASH1;
      lidx = EM_LOC_W'({i_bkt_s[1], i_free_s[1].way});
      ldec = DEC_INSERT;
    end else if (i_cam_free_vld_s) begin
      ltbl = EMT_CAM;
      lidx = EM_LOC_W'(i_cam_free_slot_s);
      ldec = DEC_INSERT;
    end else begin
      ldec = DEC_FAIL;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Stage S: aging decision
  // -----------------------------------------------------------------------------------------
  em_age_st_t ast;
  dec_e       adec;

  always_comb begin
    case (atbl_s_r)
      EMT_HASH0: ast = i_age_s[0];
      EMT_HASH1: ast = i_age_s[1];
      default:   ast = i_cam_age_s;
    endcase
    if (!ast.valid) begin
      adec = DEC_NONE;
    end else if (ast.hit) begin
      adec = DEC_CLEAR;
    end else if (!ast.is_static) begin
      adec = DEC_REMOVE;
    end else begin
      adec = DEC_NONE;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Stage S: the slot's decision and its hit-bit write
  // -----------------------------------------------------------------------------------------
  dec_e                   dec;
  em_tbl_e                dtbl;
  logic    [EM_LOC_W-1:0] didx;
  logic                   hw_go;

  always_comb begin
    dec  = DEC_NONE;
    dtbl = EMT_HASH0;
    didx = '0;
    if (op_s_r && kind_s_r == EMO_LEARN) begin
      dec  = ldec;
      dtbl = ltbl;
      didx = lidx;
    end else if (op_s_r) begin
      dec  = adec;
      dtbl = atbl_s_r;
      didx = EM_LOC_W'(aidx_s_r);
    end
    hw_go = (dec == DEC_MOVE) || (dec == DEC_INSERT) || (dec == DEC_CLEAR);
  end

  always_comb begin
    for (int t = 0; t < 2; t++) begin
      o_hw_vld[t] = hw_go && (dtbl == em_tbl_e'(t));
    end
    o_hw_addr     = didx[IW-1:0];
    o_hw_data     = (dec != DEC_CLEAR);
    o_cam_hw_vld  = hw_go && (dtbl == EMT_CAM);
    o_cam_hw_slot = didx[SW-1:0];
    o_cam_hw_data = (dec != DEC_CLEAR);
  end

  // -----------------------------------------------------------------------------------------
  // Stage W: entry write; then events and interrupt pulses
  // -----------------------------------------------------------------------------------------
  logic                     w_vld_r;
  logic                     w_blk_r;
  em_tbl_e                  w_tbl_r;
  logic      [EM_LOC_W-1:0] w_idx_r;
  em_entry_t                w_entry_r;
  dec_e                     w_dec_r;
  logic                     w_ntf_r;
  logic                     mw_nxt;

  assign mw_nxt = (dec == DEC_MOVE) || (dec == DEC_INSERT) || (dec == DEC_REMOVE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_vld_r <= 1'b0;
      w_blk_r <= 1'b0;
      w_dec_r <= DEC_NONE;
    end else begin
      w_vld_r <= mw_nxt;
      w_blk_r <= op_s_r;
      w_dec_r <= dec;
    end
  end

  always_ff @(posedge i_clk) begin
    if (mw_nxt) begin
      w_tbl_r   <= dtbl;
      w_idx_r   <= didx;
      w_entry_r <= (dec == DEC_REMOVE) ? '0 : lentry;
    end
  end

  always_ff @(posedge i_clk) begin
    if (op_s_r) begin
      w_ntf_r <= i_age_ntf_en;
    end
  end

  assign o_mw_vld   = w_vld_r;
  assign o_mw_tbl   = w_tbl_r;
  assign o_mw_idx   = w_idx_r;
  assign o_mw_entry = w_entry_r;
  assign o_blk      = op_s_r || w_blk_r;

  logic    evt_vld_r;
  em_evt_e evt_idx_r;
  logic    irq_fail_r;
  logic    irq_age_r;
  em_evt_e evt_idx_nxt;

  always_comb begin
    case (w_dec_r)
      DEC_DUP:    evt_idx_nxt = EMEV_LEARN_DUP;
      DEC_MOVE:   evt_idx_nxt = EMEV_LEARN_MOVE;
      DEC_INSERT: evt_idx_nxt = EMEV_LEARN_INSERT;
      DEC_FAIL:   evt_idx_nxt = EMEV_LEARN_FAIL;
      default:    evt_idx_nxt = EMEV_AGE_OUT;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_vld_r  <= 1'b0;
      irq_fail_r <= 1'b0;
      irq_age_r  <= 1'b0;
    end else begin
      evt_vld_r  <= (w_dec_r != DEC_NONE) && (w_dec_r != DEC_CLEAR);
      irq_fail_r <= (w_dec_r == DEC_FAIL);
      irq_age_r  <= (w_dec_r == DEC_REMOVE) && w_ntf_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_dec_r != DEC_NONE) begin
      evt_idx_r <= evt_idx_nxt;
    end
  end

  always_comb begin
    o_evt     = '0;
    o_evt.vld = evt_vld_r || i_qfull;
    o_evt.idx = CNT_IDX_W'(i_qfull ? EMEV_LEARN_QFULL : evt_idx_r);
  end

  assign o_irq_learn_fail = irq_fail_r;
  assign o_irq_age_out    = irq_age_r;

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  a_issue_idle_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_op_h |-> !i_lkp_vld && !op_r_r)
  else $error("ita_em_mnt: slot issued with a lookup or right after another slot");

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(grant_learn && grant_age))
  else $error("ita_em_mnt: learn and aging slot granted together");

  a_pop_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lq_pop |-> i_lq_vld)
  else $error("ita_em_mnt: learn-queue pop without a head");

  a_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(evt_vld_r && i_qfull))
  else $error("ita_em_mnt: two maintenance events in one cycle");

  a_mw_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_mw_vld |-> ((o_mw_tbl == EMT_CAM) ? (32'(o_mw_idx) < CFG.MAC_CAM)
                   : ((o_mw_tbl != 2'd3) && (32'(o_mw_idx) < BUCKET_ENTRIES))))
  else $error("ita_em_mnt: maintenance write index out of range");

  a_mw_dest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mw_vld && o_mw_entry.valid |-> dest_ok(
      CFG, o_mw_entry.dest
  ))
  else $error("ita_em_mnt: maintenance write of an invalid destination");

  a_no_write_of_static :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   op_s_r && (dec == DEC_MOVE) |-> !i_res_s.is_static)
  else $error("ita_em_mnt: learn move of a static entry");

endmodule : ita_em_mnt
