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
// Latency: the response two cycles after the access is served (ita_ta_front).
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

  // -----------------------------------------------------------------------------------------
  // Front end (ita_ta_front): capture, pending access, slot claim after TA_CLAIM_WAIT cycles
  // of waiting (one cycle, again every TA_CLAIM_WAIT cycles), response two cycles after the
  // access is served
  // -----------------------------------------------------------------------------------------
  typedef struct packed {
    sel_e                   sel;
    logic                   err;
    logic [LPM_LEVEL_W-1:0] level;
    logic [AW-1:0]          addr;
    lpm_ta_entry_t          wdata;
  } cap_t;

  typedef struct packed {
    sel_e                   sel;
    logic [LPM_LEVEL_W-1:0] level;
    logic [LPM_STRIDE-1:0]  idx;    // root family or status index
  } s1_t;

  cap_t                 req_cap;
  cap_t                 ta;
  logic                 ta_vld;
  logic                 ta_wr;
  logic                 ta_node;
  logic                 ta_serve;
  s1_t                  s1_in;
  s1_t                  p1;
  logic [TA_DATA_W-1:0] p1_rdata;
  logic                 rsp_vld;
  logic [ TA_TAG_W-1:0] rsp_tag;
  logic                 rsp_err;
  logic [TA_DATA_W-1:0] rsp_rdata;

  assign req_cap = '{
          sel: req_sel,
          err: req_err,
          level: req_level,
          addr: i_ta_req.index[AW-1:0],
          wdata: req_entry
      };

  assign s1_in = '{sel: ta.sel, level: ta.level, idx: ta.addr[LPM_STRIDE-1:0]};

  ita_ta_front #(
      .TGW  (TA_TAG_W),
      .FW   ($bits(cap_t)),
      .SW   ($bits(s1_t)),
      .RW   (TA_DATA_W),
      .CLAIM(ita_common_pkg::CLAIM_PULSE),
      .WAIT (TA_CLAIM_WAIT)
  ) u_front (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_own         (own),
      .i_tag         (i_ta_req.tag),
      .i_wr          (i_ta_req.wr),
      .i_fields      (req_cap),
      .i_direct      (1'b0),
      .i_direct_err  (1'b0),
      .i_direct_rdata('0),
      .o_pend        (ta_vld),
      .o_wr          (ta_wr),
      .o_fields      (ta),
      .i_active      (i_init_done),
      .i_serve       (ta_serve),
      .i_err         (ta.err),
      .i_s1_fields   (s1_in),
      .o_s1_fields   (p1),
      .i_rdata       (p1_rdata),
      .o_claim       (o_ta_stall),
      /* verilator lint_off PINCONNECTEMPTY */
      // The wait count is the front end's own (no bound checked here).
      .o_wait        (),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_rsp_vld     (rsp_vld),
      .o_rsp_tag     (rsp_tag),
      .o_rsp_err     (rsp_err),
      .o_rsp_rdata   (rsp_rdata)
  );

  assign o_ta_rsp = '{vld: rsp_vld, tag: rsp_tag, err: rsp_err, rdata: rsp_rdata};

  // -----------------------------------------------------------------------------------------
  // Service
  // -----------------------------------------------------------------------------------------
  assign ta_node  = ta_vld && i_init_done && !ta.err && ta.sel == SEL_NODE;

  always_comb begin
    o_node_go = '0;
    for (int unsigned k = 0; k < LPM_LEVELS; k++) begin
      o_node_go[k] = ta_node && (32'(ta.level) == k) && i_level_idle[k];
    end
    ta_serve = ta_vld && i_init_done && (ta.err || ta.sel != SEL_NODE || (|o_node_go));
  end

  assign o_node_we    = ta_wr;
  assign o_node_addr  = ta.addr;
  assign o_node_wdata = ta.wdata;
  assign o_root_we    = ta_serve && ta.sel == SEL_ROOT && ta_wr && !ta.err;
  assign o_root_idx   = ta.addr[1:0];
  assign o_root_wdata = ta.wdata;
  assign o_wr_pending = ta_vld && ta_wr && !ta.err;

  // -----------------------------------------------------------------------------------------
  // Read data in the cycle after the access is served (node read data arrives)
  // -----------------------------------------------------------------------------------------
  always_comb begin
    p1_rdata = '0;
    case (p1.sel)
      SEL_ROOT: begin
        for (int unsigned f = 0; f < LPM_FAMILIES; f++) begin
          if (32'(p1.idx) == f) begin
            p1_rdata = TA_DATA_W'(i_root_rdata[f]);
          end
        end
      end
      SEL_STATUS: begin
        if (p1.idx == '0) begin
          p1_rdata[0]     = i_drained;
          p1_rdata[1]     = i_init_done;
          p1_rdata[31:16] = i_wr_count;
        end else begin
          for (int unsigned k = 0; k < LPM_LEVELS; k++) begin
            if (32'(p1.idx) == k + 1) begin
              p1_rdata[15:0]  = 16'(POOLS[k]);
              p1_rdata[23:16] = 8'(LPM_STRIDE);
            end
          end
        end
      end
      default: begin
        for (int unsigned k = 0; k < LPM_LEVELS; k++) begin
          if (32'(p1.level) == k) begin
            p1_rdata = TA_DATA_W'(i_node_rdata[k]);
          end
        end
      end
    endcase
  end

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
