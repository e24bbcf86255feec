// ita_bm_hold: read hold of the buffer manager: asks the editor for one cycle without a cell
// read, so that an access that waited its claim time gets the slot the reads keep taking.
//
// Function: a hold request comes from an access that waited its claim time and is not served
// this cycle because a cell read takes what it needs: a TBL_BM_CELL access whose bank the
// queued read takes, a TBL_BM_LINK read (a cell read request takes the link RAM read port), a
// cell write held back BM_W_WAIT cycles in a row (its only bank taken by the queued read).
// A request in cycle c raises o_rd_hold in c+1; the editor grants no read in c+1, so no read
// request reaches the buffer manager in c+2: the link read is served in c+2, and the queued
// read (a request of c+1) goes in c+2 and leaves the queue empty in c+3, when the cell access
// or else the held write takes its bank before the new read of c+3 (which is queued).
// Spacing: a gap counter keeps holds at least BM_HOLD_GAP cycles apart; a request waits while
// it runs. The editor loses one read cycle per hold.
// Latency: request to o_rd_hold 1 cycle, up to BM_HOLD_GAP - 1 more while the gap runs.
// Handshakes: o_rd_hold is a one-cycle pulse; the editor issues no read request in the cycle
// after it (the editor asserts that). A read that comes anyway is served as usual: the claim
// then waits for the next hold or a cycle the reads leave, as it would without the hold.
module ita_bm_hold
  import ita_bm_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    // Table access that claims a slot and is not served this cycle
    input  logic i_hold_cell,  // TBL_BM_CELL, its bank taken by the queued read
    input  logic i_hold_link,  // TBL_BM_LINK read, link RAM read port taken by a cell read
    // Cell write and its grant; a table access granted on a bank
    input  logic i_w_req,
    input  logic i_w_go,
    input  logic i_t_go,
    // Cell read request of the cycle (for the assertions: the editor honoured the hold)
    input  logic i_rd_vld,
    // To the editor's cell-read arbitration
    output logic o_rd_hold
);

  localparam int unsigned WCW = $clog2(BM_W_WAIT + 1);
  localparam int unsigned GCW = $clog2(BM_HOLD_GAP);

  if ((BM_W_WAIT < 1) || (BM_HOLD_GAP < 4)) begin : g_param_error
    $error("ita_bm_hold: BM_W_WAIT must be at least 1 and BM_HOLD_GAP at least 4");
  end

  logic [WCW-1:0] w_wait_r;  // cycles the current cell write has been held back in a row
  logic           w_claim;  // ... it waited its claim time and is held back again
  logic           req;
  logic [GCW-1:0] gap_r;  // cycles until a hold may be raised again
  logic           hold_nxt;
  logic           hold_r;

  assign w_claim  = i_w_req && !i_w_go && (32'(w_wait_r) >= BM_W_WAIT);
  assign req      = i_hold_cell || i_hold_link || w_claim;
  assign hold_nxt = req && (gap_r == '0);

  // Wait of the cell write: counts the cycles it is held back, from zero at each grant (a
  // cycle without a request also starts it again).
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_wait_r <= '0;
    end else if (!i_w_req || i_w_go) begin
      w_wait_r <= '0;
    end else if (32'(w_wait_r) < BM_W_WAIT) begin
      w_wait_r <= w_wait_r + 1'b1;
    end
  end

  // Gap between holds
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r  <= '0;
      hold_r <= 1'b0;
    end else begin
      hold_r <= hold_nxt;
      if (hold_nxt) begin
        gap_r <= GCW'(BM_HOLD_GAP - 1);
      end else if (gap_r != '0) begin
        gap_r <= gap_r - 1'b1;
      end
    end
  end

  assign o_rd_hold = hold_r;

  // ---------------------------------------------------------------------------------------
  // Assertions: the outcome of a hold that the editor honoured (no read in the next cycle)
  // ---------------------------------------------------------------------------------------
  // A claiming link read has the link RAM read port in the cycle without a read.
  a_hold_link_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_hold ##1 !i_rd_vld |-> !i_hold_link)
  else $error("ita_bm_hold: link table read still waiting in the cycle after a hold");
  // The read queue is empty in the cycle after that: a claiming cell access takes its bank,
  a_hold_cell_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_hold ##1 !i_rd_vld |=> !i_hold_cell)
  else $error("ita_bm_hold: cell table access still waiting two cycles after a hold");
  // ... and so does a claiming cell write, unless a table access takes a bank first.
  a_hold_write_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_hold ##1 !i_rd_vld |=> !w_claim || i_t_go)
  else $error("ita_bm_hold: held cell write still waiting two cycles after a hold");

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
