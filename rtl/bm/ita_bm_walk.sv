// ita_bm_walk: returns the cells of dropped frames and of released multicast frames to the
// free lists.
//
// Function: takes frames (head cell, cell count) from the walk queue (dropped frames) and the
// release queue (multicast frames whose reference count reached zero), alternating when both
// hold one, and walks each cell chain in two steps per cell:
//   link step: the link entry of the current cell is read (not for the frame's last cell) and
//     the cell moves into the push register; needs the link RAM read port (i_link_free) and a
//     free push register;
//   push step: the cell in the push register enters its bank's free list; needs that bank's
//     push port (a cell freed by a read has priority).
// One cell per cycle when both are free; a one-cell frame needs no link read, so a stream of
// dropped 64-byte frames returns at one frame per cycle. The next frame is taken in the cycle
// the previous one's last cell takes its link step.
// Hazards: the two steps need different cycles of the read hold's slot (the link port in the
// cycle without a read request, the push port in the cycle after it), hence the push register.
// The walker asks for the read hold when it has made no step for BM_W_WAIT cycles; its wait
// without a step is bounded by BM_CLAIM_MAX while the editor honours the hold (asserted).
// Latency: a link entry read in cycle c gives the next cell in cycle c+1.
// Handshakes: first-word-fall-through heads of the two queues with their pops.
module ita_bm_walk
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_bm_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Walk queue (dropped frames) and release queue (released multicast frames)
    input  logic                       i_wq_vld,
    input  bm_walk_t                   i_wq,
    output logic                       o_wq_pop,
    input  logic                       i_rq_vld,
    input  bm_walk_t                   i_rq,
    output logic                       o_rq_pop,
    // Free list push ports
    input  logic     [            1:0] i_rd_push,        // taken by read frees
    output logic     [            1:0] o_push,
    output logic     [bidx_w(CFG)-1:0] o_push_idx,
    // Link RAM read port
    input  logic                       i_link_free,      // no other read this cycle
    output logic                       o_link_re,
    output logic     [cptr_w(CFG)-1:0] o_link_raddr,
    input  logic     [cptr_w(CFG)-1:0] i_link_rdata,
    output logic                       o_link_want,      // a link step is ready but for the port
    // Read hold request, status
    output logic                       o_hold_req,
    input  logic                       i_hold_honoured,  // no dishonoured hold since the wait began
    output logic                       o_busy
);

  localparam int unsigned CPW = cptr_w(CFG);
  localparam int unsigned BIW = bidx_w(CFG);
  localparam int unsigned WCW = $clog2(BM_CLAIM_MAX + 2);

  if (!cfg_check(CFG)) begin : g_cfg_error
    $error("ita_bm_walk: configuration not supported");
  end

  logic                  cur_vld_r;  // a cell waits for its link step
  logic                  pend_r;  // the cell is the link RAM data of this cycle
  logic     [   CPW-1:0] cur_r;
  logic     [CELL_W-1:0] rem_r;  // cells left in the frame, this one included
  logic                  pb_vld_r;  // a cell waits for its push step
  logic     [   CPW-1:0] pb_r;
  logic                  pick_rq_r;  // the release queue goes first when both hold a frame
  logic     [   CPW-1:0] cur;
  logic                  last_cell;
  logic                  push;
  logic                  step;
  logic                  load;
  logic                  load_rq;
  bm_walk_t              nxt;
  logic     [   WCW-1:0] wait_r;

  assign cur       = pend_r ? i_link_rdata : cur_r;
  assign last_cell = (rem_r == CELL_W'(1));
  assign push      = pb_vld_r && !i_rd_push[pb_r[CPW-1]];
  assign step      = cur_vld_r && (!pb_vld_r || push) && (last_cell || i_link_free);
  assign load      = (!cur_vld_r || (step && last_cell)) && (i_wq_vld || i_rq_vld);
  assign load_rq   = i_rq_vld && (!i_wq_vld || pick_rq_r);
  assign nxt       = load_rq ? i_rq : i_wq;

  assign o_wq_pop  = load && !load_rq;
  assign o_rq_pop  = load && load_rq;

  always_comb begin
    o_push = 2'b00;
    if (push) begin
      o_push[pb_r[CPW-1]] = 1'b1;
    end
  end
  assign o_push_idx   = pb_r[BIW-1:0];

  assign o_link_re    = step && !last_cell;
  assign o_link_raddr = cur;
  // A link step is ready but for the port (independent of i_link_free: no loop through it).
  assign o_link_want  = cur_vld_r && !last_cell && (!pb_vld_r || push);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_vld_r <= 1'b0;
      pend_r    <= 1'b0;
      pb_vld_r  <= 1'b0;
      pick_rq_r <= 1'b0;
    end else begin
      if (load) begin
        cur_vld_r <= 1'b1;
        pend_r    <= 1'b0;
      end else if (step) begin
        cur_vld_r <= !last_cell;
        pend_r    <= !last_cell;
      end else begin
        pend_r <= 1'b0;
      end
      if (step) begin
        pb_vld_r <= 1'b1;
      end else if (push) begin
        pb_vld_r <= 1'b0;
      end
      if (load && i_wq_vld && i_rq_vld) begin
        pick_rq_r <= !load_rq;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      cur_r <= nxt.head[CPW-1:0];
      rem_r <= nxt.ncells;
    end else if (step) begin
      rem_r <= rem_r - 1'b1;
    end else if (pend_r) begin
      // Keep the next cell: the link RAM output changes with the next read.
      cur_r <= i_link_rdata;
    end
    if (step) begin
      pb_r <= cur;
    end
  end

  // Cycles in a row with a cell waiting and no step taken.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else if (step || push || !(cur_vld_r || pb_vld_r)) begin
      wait_r <= '0;
    end else if (32'(wait_r) <= BM_CLAIM_MAX) begin
      wait_r <= wait_r + 1'b1;
    end
  end

  assign o_hold_req = (cur_vld_r || pb_vld_r) && !step && !push && (32'(wait_r) >= BM_W_WAIT);
  assign o_busy = cur_vld_r || pb_vld_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  a_job_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> (nxt.ncells != '0))
  else $error("ita_bm_walk: frame without cells in the walk or release queue");
  a_rem_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cur_vld_r |-> (rem_r != '0))
  else $error("ita_bm_walk: walking with no cells left");
  a_cell_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cur_vld_r |-> (32'(cur) < CFG.NCELLS))
  else $error("ita_bm_walk: cell pointer out of range");
  a_wait_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hold_honoured |-> (32'(wait_r) < BM_CLAIM_MAX))
  else $error("ita_bm_walk: no step for %0d cycles", wait_r);

endmodule : ita_bm_walk
