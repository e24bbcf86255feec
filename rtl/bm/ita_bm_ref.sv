// ita_bm_ref: reference counts of multicast frames, held with each frame's head cell.
//
// Function: one entry {final, count, cells} per cell, in two RAMs (one per bank), indexed by a
// frame's head cell. Two kinds of update, one per cycle, as a read-modify-write:
//   dereference (a cell read with deref, the last read of a copy): count - 1;
//   final (from the final FIFO, the enqueue stage's count of the frame's copies): count + copies,
//   final = 1, cells of the frame kept for the release.
// When an update leaves final = 1 and count = 0 the entry returns to {0, 0} and the frame is
// pushed into the release queue. Copies may be read before the frame's final: the count goes
// below zero then, and only the final (which adds every copy that was enqueued, each of which
// dereferences once) can bring it back to zero with final set.
// Hazards: a dereference has the update slot of its cycle (the cell read has no ready); a final
// takes a cycle without one and, after BM_W_WAIT cycles of waiting, asks for the read hold
// (the cycle after a hold carries no cell read). An update of the head updated in the
// previous cycle takes the entry from the write of that cycle (the RAM returns the old word).
// A release cannot wait: the release queue has an entry per buffer cell, and each live frame
// and each queued release holds a head cell of its own, so the queue never overflows.
// Latency: update read in cycle t, written in t+1, release pushed in t+2. Init sweep: every
// entry cleared, cells_per_bank cycles.
// Handshakes: i_fin_push into the final FIFO (never full: the enqueue stage checks o_fin_count).
module ita_bm_ref
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_bm_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    // Cell read requests: only vld, deref and head are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cell_rd_req_t                           i_rd_req,
    /* verilator lint_on UNUSEDSIGNAL */
    // Finals from the enqueue stage
    input  logic                                   i_fin_push,
    input  bm_fin_t                                i_fin,
    output logic         [     $clog2(BM_FIN_D):0] o_fin_count,
    // Hand-over of a multicast frame to the replicator
    input  logic                                   i_handoff,
    input  cell_ptr_t                              i_handoff_head,
    // Release queue
    output logic                                   o_rel_push,
    output bm_walk_t                               o_rel,
    input  logic         [$clog2(bm_rel_d(CFG)):0] i_rel_count,
    output logic         [                   15:0] o_live,
    // Read hold request: a final waited its claim time
    output logic                                   o_hold_req,
    // Init sweep done
    output logic                                   o_init_done
);

  localparam int unsigned CPW = cptr_w(CFG);
  localparam int unsigned BIW = bidx_w(CFG);
  localparam int unsigned DB = cells_per_bank(CFG);
  localparam int unsigned RW = ref_w(CFG);
  localparam int unsigned NCW = fcell_w(CFG);
  localparam int unsigned RD = bm_rel_d(CFG);
  localparam int unsigned LW = $clog2(RD) + 1;
  localparam int unsigned WCW = $clog2(BM_CLAIM_MAX + 2);

  if (!cfg_check(CFG) || (RW > BM_COPIES_W)) begin : g_cfg_error
    $error("ita_bm_ref: configuration not supported");
  end

  typedef struct packed {
    logic               fin;    // the frame's copies have been added
    logic signed [RW:0] count;  // copies enqueued less dereferences so far
    logic [NCW-1:0]     nc;     // cells of the frame (with the final)
  } ref_t;
  localparam int unsigned EW = $bits(ref_t);

  // Sweep
  logic                sweep_r;
  logic      [BIW-1:0] sw_idx_r;
  logic                done_r;

  // Final FIFO
  logic                fin_vld;
  bm_fin_t             fin_head;
  logic                fin_pop;

  // Update pipeline
  logic                deref;
  logic                op_vld;
  cell_ptr_t           op_head;
  logic                p1_vld_r;
  logic                p1_fin_r;
  logic      [CPW-1:0] p1_head_r;
  logic      [ RW-1:0] p1_copies_r;
  logic      [NCW-1:0] p1_nc_r;
  ref_t                rd_ent      [2];
  ref_t                cur;
  ref_t                upd;
  logic                rel;
  logic                wr_vld_r;
  logic      [CPW-1:0] wr_head_r;
  ref_t                wr_ent_r;
  logic                rel_r;
  bm_walk_t            rel_ent_r;
  logic      [ LW-1:0] live_r;
  logic      [WCW-1:0] fin_wait_r;

  // ---------------------------------------------------------------------------------------
  // Init sweep: every entry of both RAMs to {0, 0}, one index per cycle
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r  <= 1'b1;
      sw_idx_r <= '0;
      done_r   <= 1'b0;
    end else if (sweep_r) begin
      sw_idx_r <= sw_idx_r + 1'b1;
      if (32'(sw_idx_r) == DB - 1) begin
        sweep_r <= 1'b0;
        done_r  <= 1'b1;
      end
    end
  end
  assign o_init_done = done_r;

  // ---------------------------------------------------------------------------------------
  // Final FIFO
  // ---------------------------------------------------------------------------------------
  /* verilator lint_off PINCONNECTEMPTY */
  ita_sync_fifo #(
      .W($bits(bm_fin_t)),
      .D(BM_FIN_D)
  ) u_fin_fifo (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_wvalid(i_fin_push),
      .o_wready(),
      .i_wdata (i_fin),
      .o_rvalid(fin_vld),
      .i_rready(fin_pop),
      .o_rdata (fin_head),
      .o_count (o_fin_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------------------
  // Update selection (cycle t): a dereference first, a final in a cycle without one
  // ---------------------------------------------------------------------------------------
  assign deref   = i_rd_req.vld && i_rd_req.deref;
  assign fin_pop = fin_vld && !deref && done_r;
  assign op_vld  = deref || fin_pop;
  assign op_head = deref ? i_rd_req.head : fin_head.head;

  for (genvar b = 0; b < 2; b++) begin : g_ram
    logic           re;
    logic           we;
    logic [BIW-1:0] waddr;
    ref_t           wdata;

    assign re    = op_vld && (op_head[CPW-1] == 1'(b));
    assign we    = sweep_r || (p1_vld_r && (p1_head_r[CPW-1] == 1'(b)));
    assign waddr = sweep_r ? sw_idx_r : p1_head_r[BIW-1:0];
    assign wdata = sweep_r ? ref_t'('0) : upd;

    ita_ram_1r1w #(
        .W(EW),
        .D(DB)
    ) u_ram (
        .i_clk  (i_clk),
        .i_re   (re),
        .i_raddr(op_head[BIW-1:0]),
        .o_rdata(rd_ent[b]),
        .i_we   (we),
        .i_waddr(waddr),
        .i_wdata(wdata)
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_vld_r <= 1'b0;
    end else begin
      p1_vld_r <= op_vld;
    end
  end

  always_ff @(posedge i_clk) begin
    if (op_vld) begin
      p1_fin_r    <= !deref;
      p1_head_r   <= op_head[CPW-1:0];
      p1_copies_r <= RW'(fin_head.copies);
      p1_nc_r     <= NCW'(fin_head.ncells);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Update (cycle t+1): the entry from the RAM, or from the write of the previous cycle
  // ---------------------------------------------------------------------------------------
  assign cur = (wr_vld_r && (wr_head_r == p1_head_r)) ? wr_ent_r : rd_ent[p1_head_r[CPW-1]];

  always_comb begin
    upd = cur;
    if (p1_fin_r) begin
      upd.fin = 1'b1;
      upd.count = cur.count + $signed({1'b0, p1_copies_r});
      upd.nc    = p1_nc_r;
    end else begin
      upd.count = cur.count - $signed((RW + 1)'(1));
    end
    rel = upd.fin && (upd.count == '0);
    if (rel) begin
      upd.fin   = 1'b0;
      upd.count = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_vld_r <= 1'b0;
      rel_r    <= 1'b0;
    end else begin
      wr_vld_r <= p1_vld_r;
      rel_r    <= p1_vld_r && rel;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p1_vld_r) begin
      wr_head_r        <= p1_head_r;
      wr_ent_r         <= upd;
      rel_ent_r        <= '0;
      rel_ent_r.head   <= cell_ptr_t'(p1_head_r);
      rel_ent_r.ncells <= CELL_W'(cur.nc);
      if (p1_fin_r) begin
        rel_ent_r.ncells <= CELL_W'(p1_nc_r);
      end
    end
  end

  assign o_rel_push = rel_r;
  assign o_rel      = rel_ent_r;

  // ---------------------------------------------------------------------------------------
  // Live multicast frames: at most one per cell, like the queued releases
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      live_r <= live_r + LW'(i_handoff) - LW'(rel_r);
    end
  end

  assign o_live = 16'(live_r);

  // ---------------------------------------------------------------------------------------
  // A final that waits behind dereferences claims a cycle through the read hold
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fin_wait_r <= '0;
    end else if (!fin_vld || fin_pop || !done_r) begin
      fin_wait_r <= '0;
    end else if (32'(fin_wait_r) <= BM_CLAIM_MAX) begin
      fin_wait_r <= fin_wait_r + 1'b1;
    end
  end
  assign o_hold_req = fin_vld && !fin_pop && (32'(fin_wait_r) >= BM_W_WAIT);

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  a_deref_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) deref |-> done_r)
  else $error("ita_bm_ref: dereference before the init sweep finished");
  a_deref_excess :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p1_vld_r && !p1_fin_r |-> !(cur.fin && (cur.count <= 0)))
  else $error("ita_bm_ref: more dereferences than copies for head cell %0d", p1_head_r);
  a_two_finals :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p1_vld_r && p1_fin_r |-> !cur.fin)
  else $error("ita_bm_ref: second final for head cell %0d", p1_head_r);
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p1_vld_r |-> (upd.count <= $signed(
      (RW + 1)'(CFG.REP_ENTRIES + 2)
  )) && (upd.count >= -$signed(
      (RW + 1)'(CFG.REP_ENTRIES + 2)
  )))
  else $error("ita_bm_ref: reference count out of range");
  a_fin_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fin_push |-> (32'(o_fin_count) < BM_FIN_D) || fin_pop)
  else $error("ita_bm_ref: final FIFO overflow");
  a_rel_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rel_r |-> (live_r != '0))
  else $error("ita_bm_ref: release with no live multicast frame");
  // Each live frame and each queued release holds a head cell of its own.
  a_rel_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (32'(live_r) + 32'(i_rel_count)) <= RD)
  else
    $error(
        "ita_bm_ref: %0d live multicast frames and %0d queued releases, more than %0d cells",
        live_r,
        i_rel_count,
        RD
    );
  a_fin_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(fin_wait_r) < BM_CLAIM_MAX)
  else $error("ita_bm_ref: final waited %0d cycles", fin_wait_r);

  // Live head cells, for the assertions only (simulation): set at the hand-over, cleared at the
  // release.
`ifndef SYNTHESIS
  logic live_sh_r[CFG.NCELLS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < CFG.NCELLS; c++) begin
        live_sh_r[c] <= 1'b0;
      end
    end else begin
      if (rel_r) begin
        live_sh_r[rel_ent_r.head[CPW-1:0]] <= 1'b0;
      end
      if (i_handoff) begin
        live_sh_r[i_handoff_head[CPW-1:0]] <= 1'b1;
      end
    end
  end

  a_handoff_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_handoff |-> !live_sh_r[i_handoff_head[CPW-1:0]])
  else $error("ita_bm_ref: head cell %0d handed over while still live", i_handoff_head);
  a_update_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) op_vld |-> live_sh_r[op_head[CPW-1:0]])
  else $error("ita_bm_ref: update of head cell %0d, which is not live", op_head);
`endif

endmodule : ita_bm_ref
