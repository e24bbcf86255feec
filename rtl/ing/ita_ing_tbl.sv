// ita_ing_tbl: table access of the ingress aggregator, table TBL_ING_PORT (read only).
//
// Function: captures a table-access request for TBL_ING_PORT and answers it in the next
// cycle with the source's status (ita_ing_pkg::ing_tbl_port_t): packet FIFO rows visible
// and not yet read, frames waiting, receive enable and the lost-event flag. The status is
// held in flops, so no RAM slot is needed and the input is never stalled. An index above
// the CPU port or a write answers with err = 1 and zero data. Requests for other tables
// are ignored and o_ta_rsp stays zero.
// Latency: response one cycle after the request.
// Handshakes: i_ta_req.vld and o_ta_rsp.vld are one-cycle pulses.
module ita_ing_tbl
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_ing_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE,
    localparam int unsigned NS = num_src(CFG),
    localparam int unsigned LVW = lvl_w(CFG)
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Table-access bus
    input  ta_req_t                   i_ta_req,
    output ta_rsp_t                   o_ta_rsp,
    // Status per source
    input  logic    [NS-1:0][LVW-1:0] i_rows,
    input  logic    [NS-1:0][   15:0] i_frames,
    input  logic    [NS-1:0]          i_rx_enable,
    input  logic    [NS-1:0]          i_evt_lost
);

  logic          unused;
  logic          own;
  logic          idx_ok;
  ing_tbl_port_t rd;

  // Read-only table: write data and read-and-clear are not used.
  assign unused = ^{i_ta_req.wdata, i_ta_req.clr};
  assign own    = i_ta_req.vld & (i_ta_req.table_id == TBL_ING_PORT);
  assign idx_ok = (i_ta_req.index < TA_INDEX_W'(NS));

  always_comb begin
    rd = '0;
    for (int unsigned s = 0; s < NS; s++) begin
      if (i_ta_req.index == TA_INDEX_W'(s)) begin
        rd.rows      = 16'(i_rows[s]);
        rd.frames    = i_frames[s];
        rd.rx_enable = i_rx_enable[s];
        rd.evt_lost  = i_evt_lost[s];
      end
    end
  end

  // Front end (ita_ta_front): every owned request is answered in the next cycle.
  logic                 rsp_vld;
  logic [ TA_TAG_W-1:0] rsp_tag;
  logic                 rsp_err;
  logic [TA_DATA_W-1:0] rsp_rdata;

  ita_ta_front #(
      .TGW   (TA_TAG_W),
      .RW    (TA_DATA_W),
      .DIRECT(1'b1)
  ) u_front (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_own         (own),
      .i_tag         (i_ta_req.tag),
      .i_wr          (i_ta_req.wr),
      .i_fields      (1'b0),
      .i_direct      (1'b1),
      .i_direct_err  (i_ta_req.wr || !idx_ok),
      .i_direct_rdata(TA_DATA_W'(rd)),
      /* verilator lint_off PINCONNECTEMPTY */
      // Nothing waits: no pending access, no claim.
      .o_pend        (),
      .o_wr          (),
      .o_fields      (),
      .i_active      (1'b0),
      .i_serve       (1'b0),
      .i_err         (1'b0),
      .i_s1_fields   (1'b0),
      .o_s1_fields   (),
      .i_rdata       ('0),
      .o_claim       (),
      .o_wait        (),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_rsp_vld     (rsp_vld),
      .o_rsp_tag     (rsp_tag),
      .o_rsp_err     (rsp_err),
      .o_rsp_rdata   (rsp_rdata)
  );

  assign o_ta_rsp = '{vld: rsp_vld, tag: rsp_tag, err: rsp_err, rdata: rsp_rdata};

  a_rsp_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ta_rsp.vld |-> $past(own))
  else $error("ita_ing_tbl: response without a request");

  a_rsp_zero_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_ta_rsp.vld |-> o_ta_rsp == '0)
  else $error("ita_ing_tbl: response bus not zero between responses");

endmodule : ita_ing_tbl
