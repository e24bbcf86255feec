// ita_ing_pick: frame scheduler of the ingress aggregator (core clock).
//
// Function: packet-level round robin over the sources (MAC ports and the CPU port) that hold
// a complete frame, that is a status entry whose rows have all crossed into the core domain.
// Per source a head register holds the oldest status entry and the status FIFO's output the
// one after it, so a source can be picked in consecutive cycles. Eligibility compares the
// rows visible (FIFO level and prefetch register) with the rows claimed by frames picked before
// (claimed_r, released as the row reader takes rows) plus the rows of the frame to pick.
// Pipeline: cycle t registers per source the rows its head needs (claims, the pick in
// flight, the head's rows, less the rows just taken: one add) and the visible rows less the
// rows of the entry after the head; cycle t+1 compares, arbitrates (ita_rr_arb), pops the
// head and registers the pick; cycle t+2 adds the pick's rows to the claims and writes the
// frame queue. For a source picked at t the entry after its old head is its head at t+1,
// checked by the second comparison, so one frame is picked per cycle from any source.
// Source reset: while i_src_rst[s] (the source's FIFOs are in reset, seen through a
// synchronizer) the source is not picked, its head register is emptied and its claims are
// cleared. Nothing is picked before i_init_done.
// Handshakes: status FIFO valid/ready per source; frame queue valid/ready towards the row
// reader; i_row_pop per source (rows taken, 0 to 2); o_push one-hot.
module ita_ing_pick
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_ing_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE,
    localparam int unsigned NS = num_src(CFG),
    localparam int unsigned LVW = lvl_w(CFG)
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_init_done,
    // Per source: status FIFO head and pop, packet FIFO level, rows popped by the reader
    input  logic     [NS-1:0]          i_st_vld,
    input  ing_frm_t [NS-1:0]          i_st,
    output logic     [NS-1:0]          o_st_pop,
    input  logic     [NS-1:0][LVW-1:0] i_lvl,
    input  logic     [NS-1:0][    1:0] i_row_pop,
    input  logic     [NS-1:0]          i_src_rst,
    // Status entries held in the head registers (for the frames-waiting count)
    output logic     [NS-1:0]          o_held,
    // Frame queue towards the row reader
    output logic                       o_fq_vld,
    output ing_frm_t                   o_fq,
    input  logic                       i_fq_rdy,
    output logic     [NS-1:0]          o_push
);

  localparam int unsigned SW = src_w(CFG);
  localparam int unsigned RB = $clog2(core_bytes(CFG));  // bits of a byte index in a row
  localparam int unsigned CW = LVW + 1;  // claims and needs: up to a FIFO and two frames
  localparam int unsigned FQ_AW = $clog2(FQ_DEPTH);

  if (!ing_cfg_check(CFG)) begin : g_cfg_error
    $error("ita_ing_pick: configuration fails ing_cfg_check");
  end

  // Rows of a frame minus one, from its last byte position.
  function automatic logic [CW-1:0] rows_m1(len_t lastpos);
    return CW'(lastpos >> RB);
  endfunction

  // -----------------------------------------------------------------------------------------
  // Head registers: the oldest status entry of each source
  // -----------------------------------------------------------------------------------------
  logic     [NS-1:0] hd_vld_r;
  ing_frm_t [NS-1:0] hd_r;
  logic     [NS-1:0] hd_load;
  logic     [NS-1:0] gnt;

  // The head is refilled from the status FIFO when it is empty or picked now.
  assign hd_load  = i_st_vld & ~i_src_rst & (~hd_vld_r | gnt);
  assign o_st_pop = hd_load;
  assign o_held   = hd_vld_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hd_vld_r <= '0;
    end else begin
      hd_vld_r <= (hd_load | (hd_vld_r & ~gnt)) & ~i_src_rst;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned s = 0; s < NS; s++) begin
      if (hd_load[s]) begin
        hd_r[s] <= i_st[s];
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Pick register (stage 2) and claims
  // -----------------------------------------------------------------------------------------
  logic                      p_vld_r;
  logic     [SW-1:0]         p_src_r;
  ing_frm_t                  p_frm_r;
  logic     [NS-1:0]         p_sel;  // one-hot of p_src_r while p_vld_r
  logic     [NS-1:0][CW-1:0] claimed_r;
  logic     [NS-1:0][CW-1:0] claimed_nxt;

  always_comb begin
    for (int unsigned s = 0; s < NS; s++) begin
      p_sel[s] = p_vld_r & (p_src_r == SW'(s));
    end
  end

  // Rows taken by the row reader are released from the claims one cycle late (registered:
  // the reader decides them late in its cycle); the snapshot subtracts them itself, so that
  // claims and visible rows describe the same cycle.
  logic [NS-1:0][1:0] pop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pop_r <= '0;
    end else begin
      pop_r <= i_row_pop;
    end
  end

  // claimed + rows(pick) - pops as one add: the addend is the pick's rows minus one less the
  // pops, or minus the pops alone, with a carry-in for the pick's rows.
  always_comb begin
    for (int unsigned s = 0; s < NS; s++) begin
      logic [CW-1:0] addend;
      logic [CW-1:0] minus_pop;
      minus_pop = -CW'(pop_r[s]);
      addend    = minus_pop;
      if (p_sel[s]) begin
        addend = rows_m1(p_frm_r.st.lastpos) + minus_pop;
      end
      claimed_nxt[s] = claimed_r[s] + addend + CW'(p_sel[s]);
      if (i_src_rst[s]) begin
        claimed_nxt[s] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claimed_r <= '0;
    end else begin
      claimed_r <= claimed_nxt;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Stage 1: snapshot. need: rows that must be visible to pick the head, minus one (claims,
  // the pick in flight, not yet in the claims, and the head frame: one add of three). lvl2:
  // visible rows less the rows of the entry after the head, for a source whose head is
  // picked in this cycle (its next head is that entry, and its need grows by its rows).
  // -----------------------------------------------------------------------------------------
  logic [NS-1:0]          s_hd_vld_r;
  logic [NS-1:0]          s_nx_vld_r;
  logic [NS-1:0][ CW-1:0] s_need_r;
  logic [NS-1:0][ CW-1:0] s_need_nxt;
  logic [NS-1:0][LVW-1:0] s_lvl_r;
  logic [NS-1:0][   CW:0] s_lvl2_r;  // signed: bit CW set when negative
  logic [NS-1:0][   CW:0] s_lvl2_nxt;

  // An empty head register is loaded from the status FIFO in this cycle: the FIFO's entry is
  // the head the snapshot describes (and no pick of this source is in this cycle).
  always_comb begin
    for (int unsigned s = 0; s < NS; s++) begin
      logic [CW-1:0] inflight;
      len_t          hd_last;
      inflight      = p_sel[s] ? rows_m1(p_frm_r.st.lastpos) : '0;
      hd_last       = hd_vld_r[s] ? hd_r[s].st.lastpos : i_st[s].st.lastpos;
      // The rows taken in the previous cycle are already out of the level, not yet out of
      // the claims.
      s_need_nxt[s] = claimed_r[s] + inflight + rows_m1(hd_last) + CW'(p_sel[s]) - CW'(pop_r[s]);
      // lvl - (rows_m1 + 1) = lvl + ~rows_m1, in one bit more than the operands.
      s_lvl2_nxt[s] = (CW + 1)'(i_lvl[s]) + {1'b1, ~rows_m1(i_st[s].st.lastpos)};
    end
  end

  // The snapshot is control state of the scheduler: reset, loaded every cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s_hd_vld_r <= '0;
      s_nx_vld_r <= '0;
      s_need_r   <= '0;
      s_lvl_r    <= '0;
      s_lvl2_r   <= '0;
    end else begin
      s_hd_vld_r <= (hd_vld_r | i_st_vld) & ~i_src_rst;
      s_nx_vld_r <= i_st_vld;
      s_need_r   <= s_need_nxt;
      s_lvl_r    <= i_lvl;
      s_lvl2_r   <= s_lvl2_nxt;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Stage 2: eligibility, round robin, pop
  // -----------------------------------------------------------------------------------------
  logic     [ NS-1:0] elig;
  logic     [ NS-1:0] req;
  logic     [ SW-1:0] gnt_idx;
  logic               gnt_vld;
  logic               room;
  logic               take;
  logic               fq_wready;
  logic     [FQ_AW:0] fq_count;
  ing_frm_t           gnt_frm;

  // A source picked in the previous cycle (p_sel) has the snapshot's next entry as its head.
  always_comb begin
    for (int unsigned s = 0; s < NS; s++) begin
      if (p_sel[s]) begin
        elig[s] = hd_vld_r[s] & s_nx_vld_r[s] & ~s_lvl2_r[s][CW] &
            (s_lvl2_r[s][CW-1:0] > s_need_r[s]);
      end else begin
        elig[s] = hd_vld_r[s] & s_hd_vld_r[s] & ({1'b0, s_lvl_r[s]} > s_need_r[s]);
      end
    end
  end

  // Room in the frame queue for the pick in flight and a new one.
  assign room = (32'(fq_count) + 32'(p_vld_r)) < FQ_DEPTH;
  assign req  = elig & ~i_src_rst & {NS{room & i_init_done}};
  assign take = gnt_vld;

  ita_rr_arb #(
      .N (NS),
      .IW(SW)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (req),
      .i_take   (take),
      .o_gnt    (gnt),
      .o_gnt_idx(gnt_idx),
      .o_gnt_vld(gnt_vld)
  );

  assign o_push = p_sel;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_vld_r <= 1'b0;
    end else begin
      p_vld_r <= take;
    end
  end

  always_comb begin
    gnt_frm     = hd_r[gnt_idx];
    gnt_frm.src = port_t'(gnt_idx);
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      p_src_r <= gnt_idx;
      p_frm_r <= gnt_frm;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Frame queue
  // -----------------------------------------------------------------------------------------
  ita_sync_fifo #(
      .W($bits(ing_frm_t)),
      .D(FQ_DEPTH)
  ) u_fq (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_wvalid(p_vld_r),
      .o_wready(fq_wready),
      .i_wdata (p_frm_r),
      .o_rvalid(o_fq_vld),
      .i_rready(i_fq_rdy),
      .o_rdata (o_fq),
      .o_count (fq_count)
  );

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  a_fq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_vld_r |-> fq_wready)
  else $error("ita_ing_pick: frame queue written while full");

  a_gnt_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (gnt & ~hd_vld_r) == '0)
  else $error("ita_ing_pick: source picked without a held status entry");

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_st_pop & ~i_st_vld) == '0)
  else $error("ita_ing_pick: status entry popped while empty");

  a_no_pick_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_init_done |-> !take)
  else $error("ita_ing_pick: frame picked before the init sweep is done");

  for (genvar s = 0; s < NS; s++) begin : g_assert
    // Every row read belongs to a frame that was scheduled.
    a_claim_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_src_rst[s] |-> claimed_r[s] >= CW'(pop_r[s]))
    else $error("ita_ing_pick: row read from source %0d without a scheduled frame", s);
    // Claims never exceed the rows a source holds: its FIFO's RAM, the FIFO's output register
    // and the prefetch register.
    a_claim_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        claimed_r[s] <= CW'(((s == NS - 1) ? CFG.ING_CPU_ROWS : CFG.ING_ROWS) + 2))
    else $error("ita_ing_pick: claims of source %0d above the FIFO depth", s);
  end

endmodule : ita_ing_pick
