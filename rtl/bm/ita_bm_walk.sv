// ita_bm_walk: returns the cells of dropped frames to the free lists.
//
// Function: takes dropped frames (head cell, cell count) from the walk queue in order and
// walks each cell chain: every step pushes one cell into its bank's free list and, while
// cells remain, reads that cell's link entry to find the next one. A step needs the free-list
// push port of the cell's bank (a cell freed by a read has priority) and, unless it is the
// frame's last cell, the link RAM read port (a cell read request has priority). One cell per
// cycle when both are free; a one-cell frame needs no link read, so a stream of dropped
// 64-byte frames is returned at one frame per cycle. The next frame is taken in the cycle the
// previous one's last cell is pushed.
// Latency: a link entry read in cycle c gives the next cell in cycle c+1.
// Handshakes: i_wq_vld/o_wq_pop on the walk queue (first-word-fall-through).
module ita_bm_walk
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_bm_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Walk queue
    input  logic                       i_wq_vld,
    input  bm_walk_t                   i_wq,
    output logic                       o_wq_pop,
    // Free list push ports
    input  logic     [            1:0] i_rd_push,     // taken by read frees
    output logic     [            1:0] o_push,
    output logic     [bidx_w(CFG)-1:0] o_push_idx,
    // Link RAM read port
    input  logic                       i_link_free,   // no other read this cycle
    output logic                       o_link_re,
    output logic     [cptr_w(CFG)-1:0] o_link_raddr,
    input  logic     [cptr_w(CFG)-1:0] i_link_rdata,
    // Status
    output logic                       o_busy
);

  localparam int unsigned CPW = cptr_w(CFG);
  localparam int unsigned BIW = bidx_w(CFG);

  if (!cfg_check(CFG)) begin : g_cfg_error
    $error("ita_bm_walk: configuration not supported");
  end

  logic              cur_vld_r;  // a cell to push
  logic              pend_r;  // the cell is the link RAM data of this cycle
  logic [   CPW-1:0] cur_r;
  logic [CELL_W-1:0] rem_r;  // cells left in the frame, this one included
  logic [   CPW-1:0] cur;
  logic              last_cell;
  logic              step;
  logic              load;

  assign cur       = pend_r ? i_link_rdata : cur_r;
  assign last_cell = (rem_r == CELL_W'(1));
  assign step      = cur_vld_r && !i_rd_push[cur[CPW-1]] && (last_cell || i_link_free);
  assign load      = (!cur_vld_r || (step && last_cell)) && i_wq_vld;

  assign o_wq_pop  = load;

  always_comb begin
    o_push = 2'b00;
    if (step) begin
      o_push[cur[CPW-1]] = 1'b1;
    end
  end
  assign o_push_idx   = cur[BIW-1:0];

  assign o_link_re    = step && !last_cell;
  assign o_link_raddr = cur;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_vld_r <= 1'b0;
      pend_r    <= 1'b0;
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
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      cur_r <= i_wq.head[CPW-1:0];
      rem_r <= i_wq.ncells;
    end else if (step) begin
      rem_r <= rem_r - 1'b1;
    end else if (pend_r) begin
      // Keep the next cell: the link RAM output changes with the next read.
      cur_r <= i_link_rdata;
    end
  end

  assign o_busy = cur_vld_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  a_job_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> (i_wq.ncells != '0))
  else $error("ita_bm_walk: dropped frame without cells in the walk queue");
  a_rem_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cur_vld_r |-> (rem_r != '0))
  else $error("ita_bm_walk: walking with no cells left");
  a_cell_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cur_vld_r |-> (32'(cur) < CFG.NCELLS))
  else $error("ita_bm_walk: cell pointer out of range");

endmodule : ita_bm_walk
