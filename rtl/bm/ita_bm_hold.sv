// ita_bm_hold: read hold of the buffer manager: asks the editor for one cycle without a cell
// read, so that a claim that waited its time gets the slot the reads keep taking.
//
// Function: hold requests come from a TBL_BM_CELL access whose bank the queued read takes, a
// TBL_BM_LINK read beside a cell read request, a cell write held back BM_W_WAIT cycles in a
// row, the walker after BM_W_WAIT cycles without a step, and a reference-count final after
// BM_W_WAIT cycles behind dereferences. A request in cycle c raises o_rd_hold in c+1; the
// editor grants no read in c+1, so no read request reaches the buffer manager in c+2
// (o_slot2): the link RAM read port and the reference update slot are free, and the queued
// read (a request of c+1) goes. In c+3 (o_slot3) the read queue is empty and no read frees a
// cell: a claiming cell access or else the held write takes its bank, the walker's push port
// is free.
// Sharing: two pairs can need one slot: the link table read and the walker's link step (slot
// 2), the cell table access and the held write (slot 3). A turn flag per pair lets the table
// access go first unless it went first at the previous conflict of that pair
// (o_wk_first, o_w_first), so the other side waits at most one more hold.
// Spacing: holds at least BM_HOLD_GAP cycles apart (a request waits); one read lost per hold.
// Bounds: the held write waits fewer than BM_CLAIM_MAX cycles while the editor honours the
// hold (asserted; o_honoured: no read came in the cycle after a hold for BM_CLAIM_MAX cycles).
// Latency: request to o_rd_hold 1 cycle, up to BM_HOLD_GAP - 1 more while the gap runs.
module ita_bm_hold
  import ita_bm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // Table access that claims a slot and is not served this cycle
    input logic i_hold_cell,  // TBL_BM_CELL, its bank taken by the queued read
    input logic i_hold_link,  // TBL_BM_LINK read, link RAM read port taken by a cell read
    input logic i_ta_cell_claim,  // a claiming (urgent) cell access is pending
    input logic i_ta_link_claim,  // a claiming link table read is pending
    // Cell write and its grant; a table access granted on a bank
    input logic i_w_req,
    input logic i_w_go,
    input logic i_t_go,
    // Walker and reference count
    input logic i_wk_hold,
    input logic i_wk_link_want,
    input logic i_ref_hold,
    // Cell read request of the cycle (the editor honoured the hold)
    input logic i_rd_vld,
    // To the editor's cell-read arbitration
    output logic o_rd_hold,
    // Slot cycles and the turns of the two pairs
    output logic o_slot2,
    output logic o_slot3,
    output logic o_wk_first,
    output logic o_w_first,
    output logic o_w_claim_pend,
    output logic o_honoured
);

  localparam int unsigned WCW = $clog2(BM_CLAIM_MAX + 2);
  localparam int unsigned GCW = $clog2(BM_HOLD_GAP);

  if ((BM_W_WAIT < 1) || (BM_HOLD_GAP < 4) || (BM_CLAIM_MAX <= BM_W_WAIT)) begin : g_param_error
    $error("ita_bm_hold: BM_W_WAIT, BM_HOLD_GAP or BM_CLAIM_MAX out of range");
  end

  logic [WCW-1:0] w_wait_r;  // cycles the current cell write has been held back in a row
  logic           w_claim;  // ... it waited its claim time and is held back again
  logic           req;
  logic [GCW-1:0] gap_r;  // cycles until a hold may be raised again
  logic           hold_nxt;
  logic           hold_r;
  logic           slot2_r;
  logic           slot3_r;
  logic           wk_first_r;
  logic           w_first_r;
  logic [WCW-1:0] since_dis_r;  // cycles since a hold was not honoured

  assign o_w_claim_pend = i_w_req && (32'(w_wait_r) >= BM_W_WAIT);
  assign w_claim        = o_w_claim_pend && !i_w_go;
  assign req            = i_hold_cell || i_hold_link || w_claim || i_wk_hold || i_ref_hold;
  assign hold_nxt       = req && (gap_r == '0);

  // Wait of the cell write: counts the cycles it is held back, from zero at each grant (a
  // cycle without a request also starts it again).
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_wait_r <= '0;
    end else if (!i_w_req || i_w_go) begin
      w_wait_r <= '0;
    end else if (32'(w_wait_r) <= BM_CLAIM_MAX) begin
      w_wait_r <= w_wait_r + 1'b1;
    end
  end

  // Gap between holds, slot cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r   <= '0;
      hold_r  <= 1'b0;
      slot2_r <= 1'b0;
      slot3_r <= 1'b0;
    end else begin
      hold_r  <= hold_nxt;
      slot2_r <= hold_r;
      slot3_r <= slot2_r;
      if (hold_nxt) begin
        gap_r <= GCW'(BM_HOLD_GAP - 1);
      end else if (gap_r != '0) begin
        gap_r <= gap_r - 1'b1;
      end
    end
  end

  // Turns: flipped at each conflict of a pair in its slot cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wk_first_r <= 1'b0;
      w_first_r  <= 1'b0;
    end else begin
      if (slot2_r && i_ta_link_claim && i_wk_link_want) begin
        wk_first_r <= !wk_first_r;
      end
      if (slot3_r && i_ta_cell_claim && o_w_claim_pend) begin
        w_first_r <= !w_first_r;
      end
    end
  end

  // A read in the cycle after a hold: the editor did not honour it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_dis_r <= WCW'(BM_CLAIM_MAX);
    end else if (slot2_r && i_rd_vld) begin
      since_dis_r <= '0;
    end else if (32'(since_dis_r) < BM_CLAIM_MAX) begin
      since_dis_r <= since_dis_r + 1'b1;
    end
  end

  assign o_rd_hold  = hold_r;
  assign o_slot2    = slot2_r;
  assign o_slot3    = slot3_r;
  assign o_wk_first = wk_first_r;
  assign o_w_first  = w_first_r;
  assign o_honoured = (32'(since_dis_r) >= BM_CLAIM_MAX);

  // ---------------------------------------------------------------------------------------
  // Assertions: the outcome of a hold that the editor honoured (no read in the next cycle)
  // ---------------------------------------------------------------------------------------
  // A claiming link read has the link RAM read port in the cycle without a read, unless the
  // walker has the turn.
  a_hold_link_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_hold ##1 !i_rd_vld && !(wk_first_r && i_wk_link_want) |-> !i_hold_link)
  else $error("ita_bm_hold: link table read still waiting in the cycle after a hold");
  // The read queue is empty in the cycle after that: a claiming cell access takes its bank,
  // unless the held write has the turn,
  a_hold_cell_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_hold ##1 !i_rd_vld ##1 !(w_first_r && o_w_claim_pend) |-> !i_hold_cell)
  else $error("ita_bm_hold: cell table access still waiting two cycles after a hold");
  // ... and so does a claiming cell write, unless a table access takes a bank first.
  a_hold_write_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_hold ##1 !i_rd_vld |=> !w_claim || i_t_go)
  else $error("ita_bm_hold: held cell write still waiting two cycles after a hold");
  // The held write's wait is bounded while the editor honours the hold.
  a_write_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_honoured |-> (32'(w_wait_r) < BM_CLAIM_MAX))
  else $error("ita_bm_hold: cell write held back %0d cycles", w_wait_r);

  // At least BM_HOLD_GAP cycles from one hold to the next, counted apart from the gap counter
  // (simulation only: synthesis has no use for it).
`ifndef SYNTHESIS
  int unsigned since_sh_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_sh_r <= BM_HOLD_GAP;
    end else if (o_rd_hold) begin
      since_sh_r <= 1;
    end else if (since_sh_r < BM_HOLD_GAP) begin
      since_sh_r <= since_sh_r + 1;
    end
  end

  a_hold_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_hold |-> (since_sh_r >= BM_HOLD_GAP))
  else $error("ita_bm_hold: read hold %0d cycles after the previous one", since_sh_r);
`endif

endmodule : ita_bm_hold
