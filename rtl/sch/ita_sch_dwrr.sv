// ita_sch_dwrr: DWRR group of one port's queue stage.
//
// Function: per queue a deficit in bytes (signed, held at 0 while the queue is not a member).
// Among the eligible members E, those with a deficit > 0 form P. P not empty: the choice is the
// first queue of P from the pointer on (pointer included, modulo N). P empty, E not empty: a
// round start adds each E queue's quantum (weight << (SCH_QUANTUM_BASE + shift)) to its
// deficit and moves the pointer by one; no choice in that cycle. The port stage's decision with
// a DWRR choice (i_take) sets the pointer to the chosen queue. A charge (i_chg_hit) adds the
// negated frame length after the decision, so deficits may go negative.
// Latency: choice combinational from registered deficits; deficit and pointer updates on the
// next edge.
// Hazards: a charge and a round start on one deficit in one cycle cannot happen without a
// membership write under traffic (the charged queue still holds its positive deficit, so P is
// not empty); should a write cause it, the charge is applied and the quantum is not. A decision
// with a DWRR choice and a round start likewise: the decision's pointer wins. Both asserted
// while no configuration write is recent.
module ita_sch_dwrr
  import ita_sch_pkg::*;
#(
    parameter int unsigned N = 8,
    parameter int unsigned MAX_FRAME = 9216,  // largest frame in bytes (for assertions)
    parameter int unsigned IW = (N > 1) ? $clog2(N) : 1
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // Configuration
    input  logic        [ N-1:0] i_member,     // DWRR group membership
    input  sch_weight_t [ N-1:0] i_weight,
    input  sch_qshift_t          i_qshift,     // quantum unit of the port
    // Eligible queues (available and shaper open), all queues of the port
    input  logic        [ N-1:0] i_elig,
    // Charge of a dequeued frame of this group
    input  logic        [ N-1:0] i_chg_hit,    // one-hot or zero
    input  sch_neg_t             i_chg_neg,    // -(frame length)
    // Decision of the port stage with this group's choice, and the chosen queue
    input  logic                 i_take,
    input  logic        [IW-1:0] i_take_idx,
    // For the assertions: no configuration write in the last cycles
    input  logic                 i_cfg_quiet,
    // Choice
    output logic                 o_vld,
    output logic        [IW-1:0] o_idx,
    output logic        [ N-1:0] o_sel,
    // State
    output sch_def_t    [ N-1:0] o_deficit,
    output logic        [ N-1:0] o_pos,        // deficit > 0
    output logic        [IW-1:0] o_ptr
);

  if (N < 1) begin : g_param_error
    $error("ita_sch_dwrr: N must be at least 1");
  end

  sch_def_t [ N-1:0] def_r;
  sch_def_t [ N-1:0] def_nxt;
  sch_def_t [ N-1:0] quantum;
  logic     [ N-1:0] pos;
  logic     [ N-1:0] elig;  // E
  logic     [ N-1:0] pset;  // P
  logic     [ N-1:0] from_ptr;  // queues at or after the pointer
  logic     [ N-1:0] p_hi;
  logic     [ N-1:0] sel;
  logic              round;
  logic     [IW-1:0] ptr_r;
  logic     [IW-1:0] ptr_nxt;
  logic     [IW-1:0] idx;

  // Lowest set bit of a vector.
  function automatic logic [N-1:0] lowest(logic [N-1:0] v);
    return v & (~v + 1'b1);
  endfunction

  always_comb begin
    for (int unsigned q = 0; q < N; q++) begin
      pos[q]      = !def_r[q][SCH_DEF_W-1] && (def_r[q] != '0);
      quantum[q]  = sch_def_t'(i_weight[q]) <<< (SCH_QUANTUM_BASE + 32'(i_qshift));
      from_ptr[q] = (q >= 32'(ptr_r));
    end
  end

  assign elig  = i_elig & i_member;
  assign pset  = elig & pos;
  assign round = (elig != '0) && (pset == '0);
  assign p_hi  = pset & from_ptr;
  assign sel   = (p_hi != '0) ? lowest(p_hi) : lowest(pset);

  always_comb begin
    idx = '0;
    for (int unsigned q = 0; q < N; q++) begin
      if (sel[q]) begin
        idx = IW'(q);
      end
    end
  end

  // Deficit: one add per cycle, of the charge or of the quantum.
  always_comb begin
    for (int unsigned q = 0; q < N; q++) begin
      if (!i_member[q]) begin
        def_nxt[q] = '0;
      end else if (i_chg_hit[q]) begin
        def_nxt[q] = def_r[q] + sch_def_t'(i_chg_neg);
      end else if (round && elig[q]) begin
        def_nxt[q] = def_r[q] + quantum[q];
      end else begin
        def_nxt[q] = def_r[q];
      end
    end
  end

  // Pointer: the decided queue, else one on at a round start.
  always_comb begin
    if (i_take) begin
      ptr_nxt = i_take_idx;
    end else if (round) begin
      ptr_nxt = (32'(ptr_r) == N - 1) ? '0 : ptr_r + 1'b1;
    end else begin
      ptr_nxt = ptr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      def_r <= '0;
      ptr_r <= '0;
    end else begin
      def_r <= def_nxt;
      ptr_r <= ptr_nxt;
    end
  end

  assign o_vld     = (pset != '0);
  assign o_idx     = idx;
  assign o_sel     = sel;
  assign o_deficit = def_r;
  assign o_pos     = pos;
  assign o_ptr     = ptr_r;

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  a_dwrr_sel_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(sel))
  else $error("ita_sch_dwrr: select not one-hot");

  a_dwrr_sel_pos :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (sel & ~pset) == '0)
  else $error("ita_sch_dwrr: selected queue not eligible with a positive deficit");

  a_charge_round_excl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cfg_quiet |-> !(round && ((i_chg_hit & elig) != '0)))
  else $error("ita_sch_dwrr: charge and round start on one deficit in one cycle");

  a_ptr_update_excl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cfg_quiet |-> !(i_take && round))
  else $error("ita_sch_dwrr: DWRR decision in a round-start cycle");

  a_dwrr_chg_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_chg_hit))
  else $error("ita_sch_dwrr: charge of more than one deficit");

  // A deficit is charged only after a choice with a positive deficit and gains a quantum only
  // when it is not positive: it stays within (-MAX_FRAME, largest quantum].
  for (genvar q = 0; q < N; q++) begin : g_bounds
    a_deficit_bounds :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (def_r[q] >= -sch_def_t'(MAX_FRAME)) &&
        (def_r[q] <= (sch_def_t'(8'hff) <<< (SCH_QUANTUM_BASE + 7))))
    else $error("ita_sch_dwrr: deficit of queue %0d out of bounds: %0d", q, def_r[q]);
  end

endmodule : ita_sch_dwrr
