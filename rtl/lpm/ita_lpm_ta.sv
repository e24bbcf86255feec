// ita_lpm_ta: table access of the prefix-match engine (TBL_LPM_NODE, TBL_LPM_ROOT,
// TBL_LPM_STATUS).
//
// Function: captures the one outstanding access, checks it (index in range; on a write the
// next hop below CFG.NHOPS, a child pointer inside the next level's pool, no child at the
// last level; status is read only) and serves it: a root or status access, or an erroneous
// one, the cycle after the request; a node access of level k in the first cycle in which the
// level-k RAM has no lookup read (i_level_idle). After TA_CLAIM_WAIT cycles of waiting it
// raises o_ta_stall for one cycle (again every TA_CLAIM_WAIT cycles) so that the top leaves
// one lookup slot idle, which reaches level k k cycles later. Nothing is served before the
// init sweep ends. A new request replaces one still waiting (the control unit has given that
// one up after its timeout and ignores its late answer).
// Latency: the response two cycles after the access is served.
// Handshakes: request and response are one-cycle pulses; o_node_go, o_root_we one-cycle.
module ita_lpm_ta
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_lpm_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE,
    localparam int unsigned AW = LPM_NODE_W + LPM_STRIDE  // {node, entry}
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // Table-access bus
    input  ta_req_t                          i_ta_req,
    output ta_rsp_t                          o_ta_rsp,
    output logic                             o_ta_stall,
    // Init sweep finished
    input  logic                             i_init_done,
    // Node accesses, one level at a time
    input  logic          [  LPM_LEVELS-1:0] i_level_idle,
    output logic          [  LPM_LEVELS-1:0] o_node_go,
    output logic                             o_node_we,
    output logic          [          AW-1:0] o_node_addr,
    output lpm_ta_entry_t                    o_node_wdata,
    input  lpm_ta_entry_t [  LPM_LEVELS-1:0] i_node_rdata,
    // Root entries
    output logic                             o_root_we,
    output logic          [             1:0] o_root_idx,
    output lpm_ta_entry_t                    o_root_wdata,
    input  lpm_ta_entry_t [LPM_FAMILIES-1:0] i_root_rdata,
    // Status
    input  logic                             i_drained,
    input  logic          [            15:0] i_wr_count,
    output logic                             o_wr_pending
);

  localparam int unsigned CNT_W = $clog2(TA_CLAIM_WAIT);

  typedef enum logic [1:0] {
    SEL_NODE   = 2'd0,
    SEL_ROOT   = 2'd1,
    SEL_STATUS = 2'd2
  } sel_e;

  if (!lpm_cfg_check(CFG) || TA_INDEX_W != LPM_LEVEL_W + LPM_NODE_W + LPM_STRIDE) begin : g_cfg_err
    $error("ita_lpm_ta: pools or next hops do not fit the table-access layout");
  end

  // Node pool of every level, and 0 past the last level (no child allowed there).
  typedef logic [LPM_LEVELS:0][LPM_NODE_W:0] pools_t;

  function automatic pools_t pools_f();
    pools_t p;
    for (int unsigned k = 0; k <= LPM_LEVELS; k++) begin
      p[k] = (LPM_NODE_W + 1)'(lpm_nodes(CFG, k));
    end
    return p;
  endfunction

  localparam pools_t POOLS = pools_f();

  // -----------------------------------------------------------------------------------------
  // Capture and checks
  // -----------------------------------------------------------------------------------------
  logic                            own;
  sel_e                            req_sel;
  logic                            req_err;
  logic          [LPM_LEVEL_W-1:0] req_level;
  logic          [ LPM_NODE_W-1:0] req_node;
  lpm_ta_entry_t                   req_entry;
  logic          [   LPM_NODE_W:0] req_pool;  // nodes of the addressed level
  logic          [   LPM_NODE_W:0] req_child_pool;  // nodes a child pointer may address

  always_comb begin
    own = i_ta_req.vld && (i_ta_req.table_id inside {TBL_LPM_NODE, TBL_LPM_ROOT, TBL_LPM_STATUS});
    case (i_ta_req.table_id)
      TBL_LPM_ROOT: req_sel = SEL_ROOT;
      TBL_LPM_STATUS: req_sel = SEL_STATUS;
      default: req_sel = SEL_NODE;
    endcase
    req_level = i_ta_req.index[TA_INDEX_W-1-:LPM_LEVEL_W];
    req_node = i_ta_req.index[LPM_STRIDE+:LPM_NODE_W];
    req_entry = i_ta_req.wdata[$bits(lpm_ta_entry_t)-1:0];
    req_entry.rsvd0 = '0;
    req_entry.rsvd1 = '0;
    req_pool = '0;
    req_child_pool = '0;
    for (int unsigned k = 0; k < LPM_LEVELS; k++) begin
      if (32'(req_level) == k) begin
        req_pool = POOLS[k];
        req_child_pool = POOLS[k+1];
      end
    end
    if (req_sel == SEL_ROOT) begin
      req_child_pool = POOLS[0];
    end
    case (req_sel)
      SEL_ROOT: req_err = 32'(i_ta_req.index) >= LPM_FAMILIES;
      SEL_STATUS: req_err = i_ta_req.wr || (32'(i_ta_req.index) >= LPM_STATUS_ENTRIES);
      default: req_err = {1'b0, req_node} >= req_pool;
    endcase
    if (i_ta_req.wr && req_sel != SEL_STATUS) begin
      if (32'(req_entry.nhop) >= CFG.NHOPS) begin
        req_err = 1'b1;
      end
      // A child at the last level meets a child pool of 0 and is refused.
      if (req_entry.child_vld && ({1'b0, req_entry.child} >= req_child_pool)) begin
        req_err = 1'b1;
      end
    end
  end

  logic                            ta_vld_r;
  logic          [   TA_TAG_W-1:0] ta_tag_r;
  logic                            ta_wr_r;
  logic                            ta_err_r;
  sel_e                            ta_sel_r;
  logic          [LPM_LEVEL_W-1:0] ta_level_r;
  logic          [         AW-1:0] ta_addr_r;
  lpm_ta_entry_t                   ta_wdata_r;

  always_ff @(posedge i_clk) begin
    if (own) begin
      ta_tag_r   <= i_ta_req.tag;
      ta_wr_r    <= i_ta_req.wr;
      ta_err_r   <= req_err;
      ta_sel_r   <= req_sel;
      ta_level_r <= req_level;
      ta_addr_r  <= i_ta_req.index[AW-1:0];
      ta_wdata_r <= req_entry;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Service
  // -----------------------------------------------------------------------------------------
  logic ta_node;
  logic ta_serve;

  assign ta_node = ta_vld_r && i_init_done && !ta_err_r && ta_sel_r == SEL_NODE;

  always_comb begin
    o_node_go = '0;
    for (int unsigned k = 0; k < LPM_LEVELS; k++) begin
      o_node_go[k] = ta_node && (32'(ta_level_r) == k) && i_level_idle[k];
    end
    ta_serve = ta_vld_r && i_init_done && (ta_err_r || ta_sel_r != SEL_NODE || (|o_node_go));
  end

  assign o_node_we    = ta_wr_r;
  assign o_node_addr  = ta_addr_r;
  assign o_node_wdata = ta_wdata_r;
  assign o_root_we    = ta_serve && ta_sel_r == SEL_ROOT && ta_wr_r && !ta_err_r;
  assign o_root_idx   = ta_addr_r[1:0];
  assign o_root_wdata = ta_wdata_r;
  assign o_wr_pending = ta_vld_r && ta_wr_r && !ta_err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ta_vld_r <= 1'b0;
    end else begin
      ta_vld_r <= own || (ta_vld_r && !ta_serve);
    end
  end

  // Slot claim after TA_CLAIM_WAIT cycles of waiting.
  logic             waiting;
  logic [CNT_W-1:0] wait_cnt_r;
  logic             stall_r;

  assign waiting = ta_vld_r && i_init_done && !ta_serve;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_cnt_r <= '0;
      stall_r    <= 1'b0;
    end else begin
      wait_cnt_r <= waiting ? wait_cnt_r + CNT_W'(1) : '0;
      stall_r    <= waiting && (wait_cnt_r == CNT_W'(TA_CLAIM_WAIT - 1));
    end
  end

  assign o_ta_stall = stall_r;

  // -----------------------------------------------------------------------------------------
  // Response: stage 1 (node read data arrives), stage 2 (registered response)
  // -----------------------------------------------------------------------------------------
  logic                      p1_vld_r;
  logic                      p1_err_r;
  logic                      p1_rd_r;
  logic    [   TA_TAG_W-1:0] p1_tag_r;
  sel_e                      p1_sel_r;
  logic    [LPM_LEVEL_W-1:0] p1_level_r;
  logic    [ LPM_STRIDE-1:0] p1_idx_r;  // root family or status index
  logic    [  TA_DATA_W-1:0] p1_rdata;
  ta_rsp_t                   rsp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_vld_r  <= 1'b0;
      rsp_r.vld <= 1'b0;
    end else begin
      p1_vld_r  <= ta_serve;
      rsp_r.vld <= p1_vld_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ta_serve) begin
      p1_err_r   <= ta_err_r;
      p1_rd_r    <= !ta_wr_r && !ta_err_r;
      p1_tag_r   <= ta_tag_r;
      p1_sel_r   <= ta_sel_r;
      p1_level_r <= ta_level_r;
      p1_idx_r   <= ta_addr_r[LPM_STRIDE-1:0];
    end
  end

  always_comb begin
    p1_rdata = '0;
    case (p1_sel_r)
      SEL_ROOT: begin
        for (int unsigned f = 0; f < LPM_FAMILIES; f++) begin
          if (32'(p1_idx_r) == f) begin
            p1_rdata = TA_DATA_W'(i_root_rdata[f]);
          end
        end
      end
      SEL_STATUS: begin
        if (p1_idx_r == '0) begin
          p1_rdata[0]     = i_drained;
          p1_rdata[1]     = i_init_done;
          p1_rdata[31:16] = i_wr_count;
        end else begin
          for (int unsigned k = 0; k < LPM_LEVELS; k++) begin
            if (32'(p1_idx_r) == k + 1) begin
              p1_rdata[15:0]  = 16'(POOLS[k]);
              p1_rdata[23:16] = 8'(LPM_STRIDE);
            end
          end
        end
      end
      default: begin
        for (int unsigned k = 0; k < LPM_LEVELS; k++) begin
          if (32'(p1_level_r) == k) begin
            p1_rdata = TA_DATA_W'(i_node_rdata[k]);
          end
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (p1_vld_r) begin
      rsp_r.tag   <= p1_tag_r;
      rsp_r.err   <= p1_err_r;
      rsp_r.rdata <= p1_rd_r ? p1_rdata : '0;
    end
  end

  assign o_ta_rsp = rsp_r.vld ? rsp_r : '0;

  // Read-and-clear applies to counters only; wdata bits above the entry layout are ignored.
  logic unused_ta_bits;
  assign unused_ta_bits = ^{i_ta_req.clr, i_ta_req.wdata};

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  a_node_go_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_node_go))
  else $error("ita_lpm_ta: node access granted at two levels");

  a_no_serve_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_init_done |-> !ta_serve)
  else $error("ita_lpm_ta: access served during the init sweep");

endmodule : ita_lpm_ta
