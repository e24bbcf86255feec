// ita_bm_release: the buffer manager's return of cells to the free lists (specification,
// chapter "Buffer manager").
//
// Function: the walk queue takes the frames dropped at the join or at the enqueue stage
// (one of the two in a cycle); the reference counts (ita_bm_ref) hold every live multicast
// frame's count and push a frame whose count reaches zero into the release queue, which has
// an entry per cell (live multicast frames and queued releases each hold at least their head
// cell, so a release never finds it full; an entry stores the head cell and the cell count
// at the configuration's widths); the walker (ita_bm_walk) walks the cell chains of both
// queues and pushes every cell into its bank's free list.
// Latency: a dropped frame's first cell is pushed at the earliest three cycles after its
// walk-queue push (FIFO head, walker push register).
// Handshakes: walk-queue pushes without ready (the join and the enqueue stage keep room,
// asserted); the walker's link reads and free-list pushes only where its ports are free.
module ita_bm_release
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_bm_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE,
    localparam int unsigned CPW = cptr_w(CFG),
    localparam int unsigned BIW = bidx_w(CFG),
    localparam int unsigned WQW = $clog2(BM_WALK_D),
    localparam int unsigned RQW = $clog2(bm_rel_d(CFG))
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    // Dropped frames of the join and of the enqueue stage
    input  logic                              i_adm_wq_push,
    input  bm_walk_t                          i_adm_wq,
    input  logic                              i_enq_wq_push,
    input  bm_walk_t                          i_enq_wq,
    output logic         [             WQW:0] o_wq_count,
    // Reference counts: cell reads, finals of the enqueue stage, hand-overs to the replicator
    input  cell_rd_req_t                      i_rd_req,
    input  logic                              i_fin_push,
    input  bm_fin_t                           i_fin,
    output logic         [$clog2(BM_FIN_D):0] o_fin_count,
    input  logic                              i_handoff,
    input  cell_ptr_t                         i_handoff_head,
    output logic         [              15:0] o_live,
    output logic         [             RQW:0] o_rq_count,
    output logic                              o_ref_hold,
    output logic                              o_ref_done,
    // Walker: free-list pushes, link RAM reads, read hold
    input  logic         [               1:0] i_rd_push,
    output logic         [               1:0] o_wk_push,
    output logic         [           BIW-1:0] o_wk_push_idx,
    input  logic                              i_link_free,
    output logic                              o_wk_re,
    output logic         [           CPW-1:0] o_wk_raddr,
    input  logic         [           CPW-1:0] i_link_rdata,
    output logic                              o_wk_link_want,
    output logic                              o_wk_hold,
    input  logic                              i_honoured,
    output logic                              o_wk_busy
);

  localparam int unsigned RQD = bm_rel_d(CFG);
  localparam int unsigned RQEW = bm_rel_w(CFG);
  localparam int unsigned NCW = fcell_w(CFG);

  logic                wq_push;
  bm_walk_t            wq_in;
  logic                wq_vld;
  bm_walk_t            wq_head;
  logic                wq_pop;
  logic                rq_push;
  bm_walk_t            rq_in;
  logic     [RQEW-1:0] rq_in_packed;
  logic                rq_vld;
  bm_walk_t            rq_head;
  logic     [RQEW-1:0] rq_head_packed;
  logic                rq_pop;

  // The join drops only in cycles in which the enqueue stage does not (ita_bm asserts it).
  assign wq_push = i_adm_wq_push || i_enq_wq_push;
  assign wq_in   = i_adm_wq_push ? i_adm_wq : i_enq_wq;

  ita_ram_fifo #(
      .W($bits(bm_walk_t)),
      .D(BM_WALK_D)
  ) u_walk_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (wq_push),
      .i_push_data(wq_in),
      .o_head_vld (wq_vld),
      .o_head     (wq_head),
      .i_pop      (wq_pop),
      .o_count    (o_wq_count),
      /* verilator lint_off PINCONNECTEMPTY */
      // A FIFO without the fill sweep is ready at once.
      .o_init_done()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  ita_bm_ref #(
      .CFG(CFG)
  ) u_ref (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rd_req      (i_rd_req),
      .i_fin_push    (i_fin_push),
      .i_fin         (i_fin),
      .o_fin_count   (o_fin_count),
      .i_handoff     (i_handoff),
      .i_handoff_head(i_handoff_head),
      .o_rel_push    (rq_push),
      .o_rel         (rq_in),
      .i_rel_count   (o_rq_count),
      .o_live        (o_live),
      .o_hold_req    (o_ref_hold),
      .o_init_done   (o_ref_done)
  );

  // Release queue: as many entries as cells (live multicast frames and queued releases each
  // hold at least their head cell), so a release never finds it full; an entry stores the
  // head cell and the cell count at the configuration's widths.
  assign rq_in_packed = {rq_in.head[CPW-1:0], rq_in.ncells[NCW-1:0]};
  always_comb begin
    rq_head        = '0;
    rq_head.head   = cell_ptr_t'(rq_head_packed[NCW+:CPW]);
    rq_head.ncells = CELL_W'(rq_head_packed[NCW-1:0]);
  end

  ita_ram_fifo #(
      .W(RQEW),
      .D(RQD)
  ) u_rel_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (rq_push),
      .i_push_data(rq_in_packed),
      .o_head_vld (rq_vld),
      .o_head     (rq_head_packed),
      .i_pop      (rq_pop),
      .o_count    (o_rq_count),
      /* verilator lint_off PINCONNECTEMPTY */
      // A FIFO without the fill sweep is ready at once.
      .o_init_done()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  ita_bm_walk #(
      .CFG(CFG)
  ) u_walk (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wq_vld       (wq_vld),
      .i_wq           (wq_head),
      .o_wq_pop       (wq_pop),
      .i_rq_vld       (rq_vld),
      .i_rq           (rq_head),
      .o_rq_pop       (rq_pop),
      .i_rd_push      (i_rd_push),
      .o_push         (o_wk_push),
      .o_push_idx     (o_wk_push_idx),
      .i_link_free    (i_link_free),
      .o_link_re      (o_wk_re),
      .o_link_raddr   (o_wk_raddr),
      .i_link_rdata   (i_link_rdata),
      .o_link_want    (o_wk_link_want),
      .o_hold_req     (o_wk_hold),
      .i_hold_honoured(i_honoured),
      .o_busy         (o_wk_busy)
  );

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  a_walk_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wq_push |-> (32'(o_wq_count) < BM_WALK_D) || wq_pop)
  else $error("ita_bm_release: walk queue overflow");
  a_rel_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rq_push |-> (32'(o_rq_count) < RQD) || rq_pop)
  else $error("ita_bm_release: release queue overflow");
  // A release-queue entry keeps the head cell and the cell count at the configuration's
  // widths.
  a_rel_entry_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rq_push |-> ((32'(rq_in.head) >> CPW) == 0) && ((32'(rq_in.ncells) >> NCW) == 0))
  else $error("ita_bm_release: release of a frame that does not fit a release-queue entry");

endmodule : ita_bm_release
