// ita_bm_adm_cfg: admission configuration of the buffer manager and its tables TBL_BM_QADM,
// TBL_BM_PADM (read and write) and TBL_BM_ADM (read only); layouts in ita_bm_pkg.
//
// Function: per global queue an alpha code and a reserve, per port a cell limit and its
// enable, in flops (reset: alpha 1 and a reserve of one cell on every queue, no port limit;
// the buffer manager chapter, "Enqueue stage and admission"). The sum of all reserves is kept
// in a register: a write of a queue's reserve adds the difference to the old one in the cycle
// after the write (one subtract in the write's cycle, one add in the next). TBL_BM_ADM shows
// the admission and reference state given as inputs.
// Latency: an access is served in the cycle after its request; the response comes two
// cycles after it is served. A written value is used by the enqueue stage from the next
// cycle (the reserve sum one cycle later).
// Handshakes: table-access bus only; an index out of range or a write to TBL_BM_ADM answers
// err = 1.
module ita_bm_adm_cfg
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_bm_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    // Table-access bus
    input  ta_req_t                                 i_ta_req,
    output ta_rsp_t                                 o_ta_rsp,
    // Configuration
    output logic       [total_queues(CFG)-1:0][3:0] o_alpha,
    output cell_cnt_t  [total_queues(CFG)-1:0]      o_reserve,
    output logic       [        BM_RSUM_W-1:0]      o_rsv_sum,
    output cell_cnt_t  [   all_ports(CFG)-1:0]      o_plim,
    output logic       [   all_ports(CFG)-1:0]      o_plim_en,
    // State shown by TBL_BM_ADM
    input  bm_ta_adm_t                              i_adm
);

  localparam int unsigned TQ = total_queues(CFG);
  localparam int unsigned NPA = all_ports(CFG);
  localparam int unsigned QIW = $clog2(TQ);
  localparam int unsigned PIW = $clog2(NPA);
  // Reset state of every queue: ALPHA code 7 (alpha = 2^(7 - 7) = 1: a queue is admitted
  // while it holds fewer cells than the shared free buffer) and a reserve of one cell (a
  // minimum-size frame to an empty queue is always admitted); the reserve sum to match.
  localparam logic [3:0] ALPHA_RST = 4'd7;
  localparam cell_cnt_t RESERVE_RST = cell_cnt_t'(1);
  localparam logic [BM_RSUM_W-1:0] RSUM_RST = BM_RSUM_W'(TQ * 32'(RESERVE_RST));

  if (!cfg_check(CFG)) begin : g_cfg_error
    $error("ita_bm_adm_cfg: configuration not supported");
  end

  typedef enum logic [1:0] {
    T_Q = 2'd0,
    T_P = 2'd1,
    T_A = 2'd2
  } tbl_e;

  logic                             pend_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // The stored request's vld (the pending flag is kept apart), clr (no table here clears on
  // read) and the reserved bits of the write data are not used.
  ta_req_t                          req_r;
  bm_ta_qadm_t                      wq;
  bm_ta_padm_t                      wp;
  /* verilator lint_on UNUSEDSIGNAL */
  tbl_e                             tbl;
  logic                             own;
  logic                             bad;
  logic                             wr_q;
  logic                             wr_p;
  logic        [      QIW-1:0]      qi;
  logic        [      PIW-1:0]      pi;
  logic        [       TQ-1:0][3:0] alpha_r;
  cell_cnt_t   [       TQ-1:0]      resv_r;
  cell_cnt_t   [      NPA-1:0]      plim_r;
  logic        [      NPA-1:0]      plim_en_r;
  logic        [BM_RSUM_W-1:0]      rsum_r;
  logic                             dlt_vld_r;
  logic        [  BM_RSUM_W:0]      dlt_r;  // new reserve less old, two's complement
  logic                             a1_vld_r;
  logic        [ TA_TAG_W-1:0]      a1_tag_r;
  logic                             a1_err_r;
  logic        [TA_DATA_W-1:0]      a1_data_r;
  logic        [TA_DATA_W-1:0]      rdata;
  ta_rsp_t                          rsp_r;
  bm_ta_qadm_t                      rq;
  bm_ta_padm_t                      rp;

  assign own = i_ta_req.vld && ((i_ta_req.table_id == TBL_BM_QADM) ||
      (i_ta_req.table_id == TBL_BM_PADM) || (i_ta_req.table_id == TBL_BM_ADM));

  always_comb begin
    tbl = T_A;
    if (req_r.table_id == TBL_BM_QADM) begin
      tbl = T_Q;
    end else if (req_r.table_id == TBL_BM_PADM) begin
      tbl = T_P;
    end
  end

  always_comb begin
    case (tbl)
      T_Q:     bad = (32'(req_r.index) >= TQ);
      T_P:     bad = (32'(req_r.index) >= NPA);
      default: bad = (req_r.index != '0) || req_r.wr;
    endcase
  end

  assign qi   = req_r.index[QIW-1:0];
  assign pi   = req_r.index[PIW-1:0];
  assign wq   = bm_ta_qadm_t'(req_r.wdata);
  assign wp   = bm_ta_padm_t'(req_r.wdata);
  assign wr_q = pend_r && !bad && req_r.wr && (tbl == T_Q);
  assign wr_p = pend_r && !bad && req_r.wr && (tbl == T_P);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alpha_r   <= {TQ{ALPHA_RST}};
      resv_r    <= {TQ{RESERVE_RST}};
      plim_r    <= '0;
      plim_en_r <= '0;
      rsum_r    <= RSUM_RST;
      dlt_vld_r <= 1'b0;
    end else begin
      dlt_vld_r <= wr_q;
      if (wr_q) begin
        alpha_r[qi] <= wq.alpha;
        resv_r[qi]  <= wq.reserve;
      end
      if (wr_p) begin
        plim_r[pi]    <= wp.limit;
        plim_en_r[pi] <= wp.en;
      end
      if (dlt_vld_r) begin
        rsum_r <= BM_RSUM_W'((BM_RSUM_W + 1)'(rsum_r) + dlt_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_q) begin
      dlt_r <= (BM_RSUM_W + 1)'(wq.reserve) - (BM_RSUM_W + 1)'(resv_r[qi]);
    end
  end

  // Read data of the access served this cycle.
  always_comb begin
    rq         = '0;
    rq.alpha   = alpha_r[qi];
    rq.reserve = resv_r[qi];
    rp         = '0;
    rp.limit   = plim_r[pi];
    rp.en      = plim_en_r[pi];
    case (tbl)
      T_Q:     rdata = TA_DATA_W'(rq);
      T_P:     rdata = TA_DATA_W'(rp);
      default: rdata = TA_DATA_W'(i_adm);
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r   <= 1'b0;
      a1_vld_r <= 1'b0;
      rsp_r    <= '0;
    end else begin
      pend_r   <= own;
      a1_vld_r <= pend_r;
      // The bus is the OR of every unit's response: all zero between responses.
      rsp_r    <= '0;
      if (a1_vld_r) begin
        rsp_r.vld   <= 1'b1;
        rsp_r.tag   <= a1_tag_r;
        rsp_r.err   <= a1_err_r;
        rsp_r.rdata <= a1_err_r ? '0 : a1_data_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (own) begin
      req_r <= i_ta_req;
    end
    if (pend_r) begin
      a1_tag_r  <= req_r.tag;
      a1_err_r  <= bad;
      a1_data_r <= req_r.wr ? '0 : rdata;
    end
  end

  assign o_alpha   = alpha_r;
  assign o_reserve = resv_r;
  assign o_rsv_sum = rsum_r;
  assign o_plim    = plim_r;
  assign o_plim_en = plim_en_r;
  assign o_ta_rsp  = rsp_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  a_rsp_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_r |-> ##2 o_ta_rsp.vld)
  else $error("ita_bm_adm_cfg: response not two cycles after the access");
  a_rsum_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(rsum_r) <= TQ * ((1 << (CELL_W + 1)) - 1))
  else $error("ita_bm_adm_cfg: reserve sum out of range");

endmodule : ita_bm_adm_cfg
