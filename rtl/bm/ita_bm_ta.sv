// ita_bm_ta: table access to the buffer manager's tables TBL_BM_CELL, TBL_BM_LINK and
// TBL_BM_STATUS (layouts in ita_bm_pkg).
//
// Function: captures a request for one of these tables (a new one replaces a pending one),
// serves it in an idle slot and answers with one response pulse carrying its tag.
//   TBL_BM_CELL   index {cell, quarter}: read or write 128 bits of a cell through the bank
//                 arbiter (a bank no cell read or write uses this cycle); the quarter is the
//                 128-bit RAM of the bank, the cell its address.
//   TBL_BM_LINK   index cell: read in a cycle without a cell read request, write in a cycle
//                 without a link write of the cell writer.
//   TBL_BM_STATUS index 0: read only.
// After BM_TA_WAIT cycles a pending access claims its slot: a cell access goes before the
// write and pushes a new cell read into the read queue, a link write stalls the cell writer
// for a cycle. Where a cell read takes the slot even so (a cell access whose bank the queued
// read takes, a link read beside a cell read request), the access asks for the read hold
// (o_hold_cell, o_hold_link; ita_bm_hold): the editor then leaves out one read, and the slot
// comes one (link read) or two (cell access) cycles after the hold. An index out of range or
// a write to TBL_BM_STATUS answers with err = 1.
// Latency: response two cycles after the access is served.
module ita_bm_ta
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_bm_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input logic i_clk,
    input logic i_rst_n,
    // Table-access bus
    input ta_req_t i_ta_req,
    output ta_rsp_t o_ta_rsp,
    // Cell access through the bank arbiter
    output logic o_t_req,
    output logic o_t_bank,
    output logic o_t_urgent,
    output logic o_t_we,
    output logic [baddr_w(CFG)-1:0] o_t_addr,
    output logic [$clog2(nsub(CFG))-1:0] o_t_sub,
    output logic [BM_QUARTER_W-1:0] o_t_wdata,
    input logic i_t_go,
    input logic [nsub(CFG)*BM_QUARTER_W-1:0] i_bank_rdata[2],
    // Link RAM
    input logic i_l_rd_free,  // no cell read this cycle
    output logic o_l_re,
    output logic [cptr_w(CFG)-1:0] o_l_raddr,
    input logic [cptr_w(CFG)-1:0] i_link_rdata,
    input logic i_l_wr_free,  // no link write of the writer
    output logic o_l_we,
    output logic [cptr_w(CFG)-1:0] o_l_waddr,
    output logic [cptr_w(CFG)-1:0] o_l_wdata,
    output logic o_stall,  // claim the link write port
    // Read hold requests: a claiming access that a cell read keeps from its slot
    output logic o_hold_cell,
    output logic o_hold_link,
    output logic o_link_claim,  // claiming link read
    // Status
    input bm_ta_status_t i_status
);

  localparam int unsigned CPW = cptr_w(CFG);
  localparam int unsigned BIW = bidx_w(CFG);
  localparam int unsigned NSUB = nsub(CFG);
  localparam int unsigned SW = $clog2(NSUB);
  localparam int unsigned WCW = $clog2(BM_TA_WAIT + 1);

  // The index has two quarter bits: four 128-bit RAMs per bank.
  if (!cfg_check(CFG) || (NSUB != 4) || (NSUB * BM_QUARTER_W != CELL_B * 8)) begin : g_cfg_error
    $error("ita_bm_ta: configuration not supported");
  end

  typedef enum logic [1:0] {
    SRC_NONE = 2'd0,
    SRC_CELL = 2'd1,
    SRC_LINK = 2'd2,
    SRC_STAT = 2'd3
  } ta_src_e;

  // Pending request
  logic                       pend_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // The stored request's vld (the pending flag is kept apart) and clr (no table of the buffer
  // manager clears on read) are not used.
  ta_req_t                    req_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [         WCW-1:0] wait_r;
  logic                       own;
  logic                       is_cell;
  logic                       is_link;
  logic                       bad;
  logic                       urgent;
  logic    [         CPW-1:0] cur_cell;
  logic    [             1:0] quarter;
  logic    [         CPW-1:0] link_idx;
  logic                       serve;
  ta_src_e                    src;
  // Response pipeline
  logic                       a1_vld_r;
  logic    [    TA_TAG_W-1:0] a1_tag_r;
  logic                       a1_err_r;
  ta_src_e                    a1_src_r;
  logic                       a1_bank_r;
  logic    [             1:0] a1_quarter_r;
  logic    [   TA_DATA_W-1:0] a1_stat_r;
  ta_rsp_t                    rsp_r;
  logic    [BM_QUARTER_W-1:0] cell_q;

  assign own = i_ta_req.vld && ((i_ta_req.table_id == TBL_BM_CELL) ||
      (i_ta_req.table_id == TBL_BM_LINK) || (i_ta_req.table_id == TBL_BM_STATUS));

  assign is_cell = (req_r.table_id == TBL_BM_CELL);
  assign is_link = (req_r.table_id == TBL_BM_LINK);
  assign cur_cell = req_r.index[2+:CPW];
  assign quarter = req_r.index[1:0];
  assign link_idx = req_r.index[CPW-1:0];

  always_comb begin
    bad = 1'b0;
    if (is_cell) begin
      bad = (req_r.index >> (2 + CPW)) != '0;
    end else if (is_link) begin
      bad = (req_r.index >> CPW) != '0;
    end else begin
      bad = (req_r.index != '0) || req_r.wr;
    end
  end

  assign urgent       = (32'(wait_r) >= BM_TA_WAIT);

  // Cell access
  assign o_t_req      = pend_r && is_cell && !bad;
  assign o_t_bank     = cur_cell[CPW-1];
  assign o_t_urgent   = urgent;
  assign o_t_we       = req_r.wr;
  assign o_t_wdata    = req_r.wdata[BM_QUARTER_W-1:0];
  // One cell per address: the quarter selects the RAM of the bank.
  assign o_t_addr     = cur_cell[BIW-1:0];
  assign o_t_sub      = SW'(quarter);

  // Link access
  assign o_l_re       = pend_r && is_link && !bad && !req_r.wr && i_l_rd_free;
  assign o_l_raddr    = link_idx;
  assign o_l_we       = pend_r && is_link && !bad && req_r.wr && (i_l_wr_free || urgent);
  assign o_l_waddr    = link_idx;
  assign o_l_wdata    = req_r.wdata[CPW-1:0];
  assign o_stall      = pend_r && is_link && !bad && req_r.wr && urgent;

  // A claiming cell access is refused only by the queued read on its bank (the arbiter puts
  // it before everything else), a claiming link read only by a cell read request.
  assign o_hold_cell  = o_t_req && urgent && !i_t_go;
  assign o_hold_link  = pend_r && is_link && !bad && !req_r.wr && urgent && !i_l_rd_free;
  assign o_link_claim = pend_r && is_link && !bad && !req_r.wr && urgent;

  always_comb begin
    serve = 1'b0;
    src   = SRC_NONE;
    if (pend_r) begin
      if (bad) begin
        serve = 1'b1;
      end else if (is_cell) begin
        serve = i_t_go;
        src   = req_r.wr ? SRC_NONE : SRC_CELL;
      end else if (is_link) begin
        serve = o_l_re || o_l_we;
        src   = req_r.wr ? SRC_NONE : SRC_LINK;
      end else begin
        serve = 1'b1;
        src   = SRC_STAT;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r   <= 1'b0;
      wait_r   <= '0;
      a1_vld_r <= 1'b0;
      rsp_r    <= '0;
    end else begin
      if (own) begin
        pend_r <= 1'b1;
        wait_r <= '0;
      end else if (serve) begin
        pend_r <= 1'b0;
      end else if (pend_r && !urgent) begin
        wait_r <= wait_r + 1'b1;
      end
      a1_vld_r <= serve;
      // The bus is the OR of every unit's response: all zero between responses.
      rsp_r    <= '0;
      if (a1_vld_r) begin
        rsp_r.vld <= 1'b1;
        rsp_r.tag <= a1_tag_r;
        rsp_r.err <= a1_err_r;
        case (a1_src_r)
          SRC_CELL: rsp_r.rdata <= TA_DATA_W'(cell_q);
          SRC_LINK: rsp_r.rdata <= TA_DATA_W'(i_link_rdata);
          SRC_STAT: rsp_r.rdata <= a1_stat_r;
          default:  rsp_r.rdata <= '0;
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (own) begin
      req_r <= i_ta_req;
    end
    if (serve) begin
      a1_tag_r     <= req_r.tag;
      a1_err_r     <= bad;
      a1_src_r     <= bad ? SRC_NONE : src;
      a1_bank_r    <= cur_cell[CPW-1];
      a1_quarter_r <= quarter;
      a1_stat_r    <= TA_DATA_W'(i_status);
    end
  end

  // The 128-bit quarter of the bank row read in the previous cycle.
  always_comb begin
    cell_q = i_bank_rdata[a1_bank_r][BM_QUARTER_W-1:0];
    for (int s = 1; s < NSUB; s++) begin
      if (32'(a1_quarter_r) == s) begin
        cell_q = i_bank_rdata[a1_bank_r][s*BM_QUARTER_W+:BM_QUARTER_W];
      end
    end
  end

  assign o_ta_rsp = rsp_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  a_go_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_t_go |-> o_t_req)
  else $error("ita_bm_ta: cell access granted without a request");
  a_serve_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) serve |-> pend_r)
  else $error("ita_bm_ta: access served without a pending request");
  a_rsp_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) serve |-> ##2 o_ta_rsp.vld)
  else $error("ita_bm_ta: response not two cycles after the access");
  a_one_link_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_l_re && o_l_we))
  else $error("ita_bm_ta: link read and write at once");

endmodule : ita_bm_ta
