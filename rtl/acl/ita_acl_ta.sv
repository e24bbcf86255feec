// ita_acl_ta: table access of the ternary ACL (TBL_ACL_ENTRY, TBL_ACL_CFG), staging
// register, commit sequence, shadow RAMs and init sweep.
//
// Function: captures the one outstanding access and checks it; staging writes (words 0 to 7)
// fill staging A and B; a control-word write (word 8) commits: the slot array writes the slot
// (and the upper half, or invalidates the partner) in the serve cycle T, the shadow RAMs take
// the slot's value, mask and control word in cycles T and T+1, and the action RAM's write
// port takes the action in cycle T+ACL_ACT_DELAY, the cycle in which the last lookup that
// compared the old slot reads its action (read-old RAM). Reads come from the shadow RAMs
// (value and mask, control word), from the default-action register and the status. The
// shadows are cleared by the init sweep; nothing is served before it ends.
// Latency: a response 3 cycles after the request; a commit's 8 cycles.
// Handshakes: request and response are one-cycle pulses; o_cm_we is a one-cycle pulse. A
// request that arrives while a commit is in progress waits for its end (a later one
// replaces it).
module ita_acl_ta
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_acl_pkg::*;
#(
    parameter  cfg_t        CFG    = CFG_EDGE,
    parameter  int unsigned NSLOTS = acl_slots(CFG),
    localparam int unsigned AW     = $clog2(NSLOTS)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // Table-access bus
    input  ta_req_t                     i_ta_req,
    output ta_rsp_t                     o_ta_rsp,
    // Init sweep finished
    output logic                        o_init_done,
    // Commit to the slot array (one-cycle pulse) and the staging register
    output logic                        o_cm_we,
    output logic        [ACL_IDX_W-1:0] o_cm_slot,
    output logic                        o_cm_ipv6,
    output logic                        o_cm_valid,
    output acl_vm_t                     o_stg_a,
    output acl_vm_t                     o_stg_b,
    input  logic        [   NSLOTS-1:0] i_upper,
    // Action RAM write port
    output logic                        o_act_we,
    output logic        [       AW-1:0] o_act_addr,
    output acl_action_t                 o_act_wdata,
    // Default action (a miss)
    output acl_action_t                 o_dflt
);

  localparam int unsigned VMW = $bits(acl_vm_t);
  localparam int unsigned CTW = $bits(acl_ctl_t);
  localparam int unsigned D = ACL_ACT_DELAY;

  if (!acl_cfg_check(CFG) || NSLOTS > (1 << (TA_INDEX_W - ACL_WORD_W))) begin : g_cfg_error
    $error("ita_acl_ta: slot count does not fit the configuration or the index layout");
  end
  if (VMW != 4 * TA_DATA_W || ACL_CW_ACT_LSB + ACL_ACT_W > TA_DATA_W) begin : g_layout_error
    $error("ita_acl_ta: staging words or control word do not fit the table-access data");
  end

  typedef enum logic [2:0] {
    RD_NONE   = 3'd0,  // a write or a refused access: data 0
    RD_VM     = 3'd1,  // a value or mask word from the key shadow
    RD_CTL    = 3'd2,  // the control word from the control shadow
    RD_DFLT   = 3'd3,  // the default action
    RD_STATUS = 3'd4   // the status word
  } rd_sel_e;

  // -----------------------------------------------------------------------------------------
  // Init sweep: both shadows cleared, one slot per cycle
  // -----------------------------------------------------------------------------------------
  logic          init_busy_r;
  logic          init_done_r;
  logic [AW-1:0] init_cnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_busy_r <= 1'b1;
      init_done_r <= 1'b0;
      init_cnt_r  <= '0;
    end else if (init_busy_r) begin
      init_busy_r <= (init_cnt_r != AW'(NSLOTS - 1));
      init_done_r <= (init_cnt_r == AW'(NSLOTS - 1));
      init_cnt_r  <= init_cnt_r + AW'(1);
    end
  end

  assign o_init_done = init_done_r;

  // -----------------------------------------------------------------------------------------
  // Capture and checks
  // -----------------------------------------------------------------------------------------
  logic                         own;
  logic                         req_cfg;  // TBL_ACL_CFG, else TBL_ACL_ENTRY
  logic        [           7:0] req_tid;
  logic        [ACL_WORD_W-1:0] req_word;
  logic                         req_slot_ok;
  logic                         req_err;
  acl_action_t                  req_act;

  always_comb begin
    req_tid = i_ta_req.table_id;
    own = i_ta_req.vld && (req_tid == TBL_ACL_ENTRY || req_tid == TBL_ACL_CFG);
    req_cfg = (req_tid == TBL_ACL_CFG);
    req_word = i_ta_req.index[ACL_WORD_W-1:0];
    req_slot_ok = 32'(i_ta_req.index[TA_INDEX_W-1:ACL_WORD_W]) < NSLOTS;
    req_act = i_ta_req.wdata[ACL_CW_ACT_LSB+:ACL_ACT_W];
    if (req_cfg) begin
      if (32'(i_ta_req.index) == ACL_CFG_DEFAULT) begin
        req_err = i_ta_req.wr && !acl_action_ok(req_act, CFG);
      end else begin
        req_err = i_ta_req.wr || (32'(i_ta_req.index) != ACL_CFG_STATUS);
      end
    end else if (i_ta_req.wr) begin
      if (req_word < ACL_W_CTRL) begin
        req_err = 1'b0;  // staging: the slot field is not used
      end else if (req_word == ACL_W_CTRL) begin
        req_err = !req_slot_ok || !acl_action_ok(req_act, CFG) ||
            (i_ta_req.wdata[ACL_CW_IPV6] && i_ta_req.index[ACL_WORD_W]);
      end else begin
        req_err = 1'b1;
      end
    end else begin
      req_err = !req_slot_ok || !(req_word < ACL_W_STG_B || req_word == ACL_W_CTRL);
    end
  end

  logic                  ta_vld_r;
  logic [  TA_TAG_W-1:0] ta_tag_r;
  logic                  ta_wr_r;
  logic                  ta_cfg_r;
  logic                  ta_err_r;
  logic [        AW-1:0] ta_slot_r;
  logic [ACL_WORD_W-1:0] ta_word_r;
  logic                  ta_idx0_r;  // TBL_ACL_CFG index bit 0: status
  logic [ TA_DATA_W-1:0] ta_wdata_r;

  always_ff @(posedge i_clk) begin
    if (own) begin
      ta_tag_r   <= i_ta_req.tag;
      ta_wr_r    <= i_ta_req.wr;
      ta_cfg_r   <= req_cfg;
      ta_err_r   <= req_err;
      ta_slot_r  <= i_ta_req.index[ACL_WORD_W+:AW];
      ta_word_r  <= req_word;
      ta_idx0_r  <= i_ta_req.index[0];
      ta_wdata_r <= i_ta_req.wdata;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Service
  // -----------------------------------------------------------------------------------------
  logic [D:1] cm_pipe_r;  // a commit was served 1 .. D cycles ago
  logic       busy;
  logic       serve;
  logic       ok_entry;  // served, accepted, TBL_ACL_ENTRY
  logic       stage_we;  // staging write
  logic       commit;  // control-word write
  logic       rd_vm;  // value or mask read
  logic       rd_ctl;  // control-word read

  assign busy     = |cm_pipe_r;
  assign serve    = ta_vld_r && init_done_r && !busy;
  assign ok_entry = serve && !ta_err_r && !ta_cfg_r;
  assign stage_we = ok_entry && ta_wr_r && (ta_word_r < ACL_W_CTRL);
  assign commit   = ok_entry && ta_wr_r && (ta_word_r == ACL_W_CTRL);
  assign rd_vm    = ok_entry && !ta_wr_r && (ta_word_r < ACL_W_STG_B);
  assign rd_ctl   = ok_entry && !ta_wr_r && (ta_word_r == ACL_W_CTRL);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ta_vld_r <= 1'b0;
    end else begin
      ta_vld_r <= own || (ta_vld_r && !serve);
    end
  end

  // Staging register: word w of A (w < 4) or B is bits [128 (w mod 4) +: 128] of {mask, value}.
  acl_vm_t stg_a_r;
  acl_vm_t stg_b_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stg_a_r <= '0;
      stg_b_r <= '0;
    end else if (stage_we) begin
      for (int unsigned w = 0; w < 4; w++) begin
        if (32'(ta_word_r) == w) begin
          stg_a_r[w*TA_DATA_W+:TA_DATA_W] <= ta_wdata_r;
        end
        if (32'(ta_word_r) == w + 4) begin
          stg_b_r[w*TA_DATA_W+:TA_DATA_W] <= ta_wdata_r;
        end
      end
    end
  end

  assign o_stg_a = stg_a_r;
  assign o_stg_b = stg_b_r;

  // Commit: the control word of the served access.
  logic        cw_valid;
  logic        cw_ipv6;
  acl_action_t cw_act;
  logic        cw_kill;  // a single entry into a pair that held an IPv6 entry

  assign cw_valid   = ta_wdata_r[ACL_CW_VALID];
  assign cw_ipv6    = ta_wdata_r[ACL_CW_IPV6];
  assign cw_act     = ta_wdata_r[ACL_CW_ACT_LSB+:ACL_ACT_W];
  assign cw_kill    = !cw_ipv6 && i_upper[{ta_slot_r[AW-1:1], 1'b1}];

  assign o_cm_we    = commit;
  assign o_cm_slot  = ACL_IDX_W'(ta_slot_r);
  assign o_cm_ipv6  = cw_ipv6;
  assign o_cm_valid = cw_valid;

  // The commit's second shadow write (T+1) and its action write (T+D).
  logic                       cm_ipv6_r;
  logic                       cm_kill_r;
  logic                       cm_valid_r;
  logic        [      AW-1:0] cm_slot_r;
  acl_action_t                cm_act_r;
  logic        [TA_TAG_W-1:0] cm_tag_r;
  logic        [        15:0] cm_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cm_pipe_r  <= '0;
      cm_count_r <= '0;
    end else begin
      cm_pipe_r  <= {cm_pipe_r[D-1:1], commit};
      cm_count_r <= cm_count_r + 16'(commit);
    end
  end

  always_ff @(posedge i_clk) begin
    if (commit) begin
      cm_ipv6_r  <= cw_ipv6;
      cm_kill_r  <= cw_kill;
      cm_valid_r <= cw_valid;
      cm_slot_r  <= ta_slot_r;
      cm_act_r   <= cw_act;
      cm_tag_r   <= ta_tag_r;
    end
  end

  assign o_act_we    = cm_pipe_r[D];
  assign o_act_addr  = cm_slot_r;
  assign o_act_wdata = cm_act_r;

  // Default action.
  acl_action_t dflt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dflt_r <= '0;
    end else if (serve && !ta_err_r && ta_cfg_r && ta_wr_r) begin
      dflt_r <= ta_wdata_r[ACL_CW_ACT_LSB+:ACL_ACT_W];
    end
  end

  assign o_dflt = dflt_r;

  // -----------------------------------------------------------------------------------------
  // Shadow RAMs: value and mask, control word
  // -----------------------------------------------------------------------------------------
  logic              second;  // the commit's second write: upper half or partner
  logic     [AW-1:0] partner;
  logic              vm_ce;
  logic              vm_we;
  logic     [AW-1:0] vm_addr;
  acl_vm_t           vm_wdata;
  acl_vm_t           vm_rdata;
  logic              ct_ce;
  logic              ct_we;
  logic     [AW-1:0] ct_addr;
  acl_ctl_t          ct_wdata;
  acl_ctl_t          ct_rdata;

  assign second  = cm_pipe_r[1] && (cm_ipv6_r || cm_kill_r);
  assign partner = {cm_slot_r[AW-1:1], ~cm_slot_r[0]};

  always_comb begin
    vm_ce    = 1'b0;
    vm_we    = 1'b0;
    vm_addr  = ta_slot_r;
    vm_wdata = stg_a_r;
    ct_ce    = 1'b0;
    ct_we    = 1'b0;
    ct_addr  = ta_slot_r;
    ct_wdata = '{upper: 1'b0, ipv6: cw_ipv6 && cw_valid, valid: cw_valid, action: cw_act};
    if (init_busy_r) begin
      vm_ce    = 1'b1;
      vm_we    = 1'b1;
      vm_addr  = init_cnt_r;
      vm_wdata = '0;
      ct_ce    = 1'b1;
      ct_we    = 1'b1;
      ct_addr  = init_cnt_r;
      ct_wdata = '0;
    end else if (second) begin
      // Upper half: staging B and its control word; partner: its control word cleared.
      vm_ce = cm_ipv6_r;
      vm_we = 1'b1;
      vm_addr = partner;
      vm_wdata = stg_b_r;
      ct_ce = 1'b1;
      ct_we = 1'b1;
      ct_addr = partner;
      ct_wdata = '{
          upper: cm_ipv6_r && cm_valid_r,
          ipv6: 1'b0,
          valid: cm_ipv6_r && cm_valid_r,
          action: '0
      };
    end else begin
      vm_ce = commit || rd_vm;
      vm_we = commit;
      ct_ce = commit || rd_ctl;
      ct_we = commit;
    end
  end

  ita_ram_1p #(
      .W(VMW),
      .D(NSLOTS)
  ) u_vm_shadow (
      .i_clk  (i_clk),
      .i_ce   (vm_ce),
      .i_we   (vm_we),
      .i_addr (vm_addr),
      .i_wdata(vm_wdata),
      .o_rdata(vm_rdata)
  );

  ita_ram_1p #(
      .W(CTW),
      .D(NSLOTS)
  ) u_ctl_shadow (
      .i_clk  (i_clk),
      .i_ce   (ct_ce),
      .i_we   (ct_we),
      .i_addr (ct_addr),
      .i_wdata(ct_wdata),
      .o_rdata(ct_rdata)
  );

  // -----------------------------------------------------------------------------------------
  // Response: stage 1 (shadow read data arrives), stage 2 (registered response)
  // -----------------------------------------------------------------------------------------
  logic                    p1_vld_r;
  logic    [ TA_TAG_W-1:0] p1_tag_r;
  logic                    p1_err_r;
  rd_sel_e                 p1_sel_r;
  logic    [          1:0] p1_word_r;
  rd_sel_e                 sel;
  logic    [TA_DATA_W-1:0] p1_rdata;
  ta_rsp_t                 rsp_r;

  always_comb begin
    sel = RD_NONE;
    if (rd_vm) begin
      sel = RD_VM;
    end else if (rd_ctl) begin
      sel = RD_CTL;
    end else if (serve && !ta_err_r && ta_cfg_r && !ta_wr_r) begin
      sel = ta_idx0_r ? RD_STATUS : RD_DFLT;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_vld_r  <= 1'b0;
      rsp_r.vld <= 1'b0;
    end else begin
      p1_vld_r  <= (serve && !commit) || cm_pipe_r[D];
      rsp_r.vld <= p1_vld_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cm_pipe_r[D]) begin
      p1_tag_r <= cm_tag_r;
      p1_err_r <= 1'b0;
      p1_sel_r <= RD_NONE;
    end else if (serve) begin
      p1_tag_r  <= ta_tag_r;
      p1_err_r  <= ta_err_r;
      p1_sel_r  <= sel;
      p1_word_r <= ta_word_r[1:0];
    end
  end

  always_comb begin
    p1_rdata = '0;
    case (p1_sel_r)
      RD_VM: begin
        for (int unsigned w = 0; w < 4; w++) begin
          if (32'(p1_word_r) == w) begin
            p1_rdata = vm_rdata[w*TA_DATA_W+:TA_DATA_W];
          end
        end
      end
      RD_CTL: begin
        p1_rdata[ACL_CW_VALID] = ct_rdata.valid;
        p1_rdata[ACL_CW_IPV6] = ct_rdata.ipv6;
        p1_rdata[ACL_CW_UPPER] = ct_rdata.upper;
        p1_rdata[ACL_CW_ACT_LSB+:ACL_ACT_W] = ct_rdata.action;
      end
      RD_DFLT: begin
        p1_rdata[ACL_CW_ACT_LSB+:ACL_ACT_W] = dflt_r;
      end
      RD_STATUS: begin
        p1_rdata[0]     = init_done_r;
        p1_rdata[31:16] = cm_count_r;
        p1_rdata[47:32] = 16'(NSLOTS);
      end
      default: p1_rdata = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (p1_vld_r) begin
      rsp_r.tag   <= p1_tag_r;
      rsp_r.err   <= p1_err_r;
      rsp_r.rdata <= p1_rdata;
    end
  end

  assign o_ta_rsp = rsp_r.vld ? rsp_r : '0;

  // Read-and-clear has no effect here; index bits above the slot field are checked by range.
  logic unused_ta_bits;
  assign unused_ta_bits = ^{i_ta_req.clr, ta_wdata_r[ACL_CW_UPPER]};

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  a_no_serve_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done_r |-> !serve)
  else $error("ita_acl_ta: access served during the init sweep");

  // The bus has one access outstanding: no request arrives while one is in service.
  a_one_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) own && init_done_r |-> !busy && !ta_vld_r)
  else $error("ita_acl_ta: request while another access is in service");

  a_ipv6_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit && cw_ipv6 |-> !ta_slot_r[0])
  else $error("ita_acl_ta: IPv6 commit at an odd slot");

endmodule : ita_acl_ta
