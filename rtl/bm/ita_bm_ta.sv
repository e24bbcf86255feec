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
// Latency: response two cycles after the access is served (ita_ta_front).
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

  // Captured request: table, index and write data (ita_ta_front holds it pending)
  typedef struct packed {
    logic                    is_cell;
    logic                    is_link;
    logic [TA_INDEX_W-1:0]   index;
    logic [BM_QUARTER_W-1:0] wdata;
  } cap_t;

  // Read-select fields kept from the serve cycle
  typedef struct packed {
    ta_src_e       src;
    logic          bank;
    logic [1:0]    quarter;
    bm_ta_status_t stat;
  } s1_t;

  cap_t                       req_cap;
  cap_t                       req_r;
  logic                       pend_r;
  logic                       req_wr;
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
  s1_t                        s1_in;
  s1_t                        a1;
  logic    [   TA_DATA_W-1:0] a1_rdata;
  logic                       rsp_vld;
  logic    [    TA_TAG_W-1:0] rsp_tag;
  logic                       rsp_err;
  logic    [   TA_DATA_W-1:0] rsp_rdata;
  logic    [BM_QUARTER_W-1:0] cell_q;

  assign own = i_ta_req.vld && ((i_ta_req.table_id == TBL_BM_CELL) ||
      (i_ta_req.table_id == TBL_BM_LINK) || (i_ta_req.table_id == TBL_BM_STATUS));

  assign req_cap = '{
          is_cell: (i_ta_req.table_id == TBL_BM_CELL),
          is_link: (i_ta_req.table_id == TBL_BM_LINK),
          index: i_ta_req.index,
          wdata: i_ta_req.wdata[BM_QUARTER_W-1:0]
      };

  // Front end: capture, pending flag, claim from BM_TA_WAIT cycles after the capture
  // (urgent), response two cycles after the access is served
  ita_ta_front #(
      .TGW  (TA_TAG_W),
      .FW   ($bits(cap_t)),
      .SW   ($bits(s1_t)),
      .RW   (TA_DATA_W),
      .CLAIM(ita_common_pkg::CLAIM_LEVEL),
      .WAIT (BM_TA_WAIT)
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
      .o_pend        (pend_r),
      .o_wr          (req_wr),
      .o_fields      (req_r),
      .i_active      (1'b1),
      .i_serve       (serve),
      .i_err         (bad),
      .i_s1_fields   (s1_in),
      .o_s1_fields   (a1),
      .i_rdata       (a1_rdata),
      .o_claim       (urgent),
      /* verilator lint_off PINCONNECTEMPTY */
      // The wait count is the front end's own (the wait bounds are asserted by ita_bm).
      .o_wait        (),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_rsp_vld     (rsp_vld),
      .o_rsp_tag     (rsp_tag),
      .o_rsp_err     (rsp_err),
      .o_rsp_rdata   (rsp_rdata)
  );

  assign o_ta_rsp = '{vld: rsp_vld, tag: rsp_tag, err: rsp_err, rdata: rsp_rdata};

  // No table of the buffer manager clears on read.
  logic unused_clr;
  assign unused_clr = i_ta_req.clr;

  assign is_cell = req_r.is_cell;
  assign is_link = req_r.is_link;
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
      bad = (req_r.index != '0) || req_wr;
    end
  end

  // Cell access
  assign o_t_req      = pend_r && is_cell && !bad;
  assign o_t_bank     = cur_cell[CPW-1];
  assign o_t_urgent   = urgent;
  assign o_t_we       = req_wr;
  assign o_t_wdata    = req_r.wdata;
  // One cell per address: the quarter selects the RAM of the bank.
  assign o_t_addr     = cur_cell[BIW-1:0];
  assign o_t_sub      = SW'(quarter);

  // Link access
  assign o_l_re       = pend_r && is_link && !bad && !req_wr && i_l_rd_free;
  assign o_l_raddr    = link_idx;
  assign o_l_we       = pend_r && is_link && !bad && req_wr && (i_l_wr_free || urgent);
  assign o_l_waddr    = link_idx;
  assign o_l_wdata    = req_r.wdata[CPW-1:0];
  assign o_stall      = pend_r && is_link && !bad && req_wr && urgent;

  // A claiming cell access is refused only by the queued read on its bank (the arbiter puts
  // it before everything else), a claiming link read only by a cell read request.
  assign o_hold_cell  = o_t_req && urgent && !i_t_go;
  assign o_hold_link  = pend_r && is_link && !bad && !req_wr && urgent && !i_l_rd_free;
  assign o_link_claim = pend_r && is_link && !bad && !req_wr && urgent;

  always_comb begin
    serve = 1'b0;
    src   = SRC_NONE;
    if (pend_r) begin
      if (bad) begin
        serve = 1'b1;
      end else if (is_cell) begin
        serve = i_t_go;
        src   = req_wr ? SRC_NONE : SRC_CELL;
      end else if (is_link) begin
        serve = o_l_re || o_l_we;
        src   = req_wr ? SRC_NONE : SRC_LINK;
      end else begin
        serve = 1'b1;
        src   = SRC_STAT;
      end
    end
  end

  assign s1_in = '{src: src, bank: cur_cell[CPW-1], quarter: quarter, stat: i_status};

  // Read data in the cycle after the access is served (a write or an error answers zero)
  always_comb begin
    case (a1.src)
      SRC_CELL: a1_rdata = TA_DATA_W'(cell_q);
      SRC_LINK: a1_rdata = TA_DATA_W'(i_link_rdata);
      SRC_STAT: a1_rdata = TA_DATA_W'(a1.stat);
      default:  a1_rdata = '0;
    endcase
  end

  // The 128-bit quarter of the bank row read in the previous cycle.
  always_comb begin
    cell_q = i_bank_rdata[a1.bank][BM_QUARTER_W-1:0];
    for (int s = 1; s < NSUB; s++) begin
      if (32'(a1.quarter) == s) begin
        cell_q = i_bank_rdata[a1.bank][s*BM_QUARTER_W+:BM_QUARTER_W];
      end
    end
  end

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
