// Equivalence miter of the deliberate test bug m28 (dv/mutants/mutants.tsv): the snapshot
// copy ita_obs_snap_copy as written (gold) against its mutated copy (gate), the same inputs
// into both, from the first reset on. Reset is asserted in the first cycle; i_cp_go only
// while o_cp_vld (the module's handshake). Every output is compared in every cycle after the
// first reset cycle; o_cp_idx while o_cp_vld, as the bank reads it only then. Entry indexes
// are below the depth (the bank's entries).
module ita_mut_m28_miter #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned AW = $clog2(DEPTH)
) (
    input logic          i_clk,
    input logic          i_rst_n,
    input logic          i_sweep,
    input logic          i_snap_req,
    input logic          i_op_vld,
    input logic [AW-1:0] i_op_idx,
    input logic [AW-1:0] i_acc_idx,
    input logic [AW-1:0] i_evt_idx,
    input logic [AW-1:0] i_drn_idx,
    input logic          i_cp_go
);
  // g_: outputs of the RTL as written, m_: of the mutated copy
  logic          g_op_pend;
  logic          g_acc_pend;
  logic          g_evt_pend;
  logic          g_drn_pend;
  logic          g_cp_vld;
  logic [AW-1:0] g_cp_idx;
  logic          g_busy;
  logic          m_op_pend;
  logic          m_acc_pend;
  logic          m_evt_pend;
  logic          m_drn_pend;
  logic          m_cp_vld;
  logic [AW-1:0] m_cp_idx;
  logic          m_busy;
  // A reset cycle has been seen. The proof's only initial value: both copies start from any
  // state, and the comparison starts after the first reset cycle.
  logic          started_r = 1'b0;

  ita_obs_snap_copy u_gold (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_sweep   (i_sweep),
      .i_snap_req(i_snap_req),
      .i_op_vld  (i_op_vld),
      .i_op_idx  (i_op_idx),
      .o_op_pend (g_op_pend),
      .i_acc_idx (i_acc_idx),
      .o_acc_pend(g_acc_pend),
      .i_evt_idx (i_evt_idx),
      .o_evt_pend(g_evt_pend),
      .i_drn_idx (i_drn_idx),
      .o_drn_pend(g_drn_pend),
      .o_cp_vld  (g_cp_vld),
      .o_cp_idx  (g_cp_idx),
      .i_cp_go   (i_cp_go),
      .o_busy    (g_busy)
  );
  ita_obs_snap_copy_gate u_gate (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_sweep   (i_sweep),
      .i_snap_req(i_snap_req),
      .i_op_vld  (i_op_vld),
      .i_op_idx  (i_op_idx),
      .o_op_pend (m_op_pend),
      .i_acc_idx (i_acc_idx),
      .o_acc_pend(m_acc_pend),
      .i_evt_idx (i_evt_idx),
      .o_evt_pend(m_evt_pend),
      .i_drn_idx (i_drn_idx),
      .o_drn_pend(m_drn_pend),
      .o_cp_vld  (m_cp_vld),
      .o_cp_idx  (m_cp_idx),
      .i_cp_go   (i_cp_go),
      .o_busy    (m_busy)
  );

  always_ff @(posedge i_clk) if (!i_rst_n) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    assume (!i_cp_go || g_cp_vld);
    assume (i_op_idx < DEPTH);
    assume (i_acc_idx < DEPTH);
    assume (i_evt_idx < DEPTH);
    assume (i_drn_idx < DEPTH);
    if (started_r) begin
      assert (g_op_pend == m_op_pend);
      assert (g_acc_pend == m_acc_pend);
      assert (g_evt_pend == m_evt_pend);
      assert (g_drn_pend == m_drn_pend);
      assert (g_cp_vld == m_cp_vld);
      assert (g_busy == m_busy);
      assert (!g_cp_vld || (g_cp_idx == m_cp_idx));
    end
  end
endmodule
