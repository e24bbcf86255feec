// Equivalence miter of the deliberate test bug m13 (dv/mutants/mutants.tsv): the parser's
// input stage ita_prs_in as written (u_gold) against its mutated copy (u_gate, module
// ita_prs_in_gate), the same inputs into both, from a reset in the first cycle on. The input
// follows the parser's rule: the stage advances (i_adv) only with a valid word (ita_prs's
// seg_go). o_ok is low when the word's record differs after the first cycle; the tail
// packet's slot (o_rec.t) is compared while the tail packet is in the word (t.act, compared
// always), as the stages read the slot only then (its offsets, number and metadata are
// registers without reset, from the packet's first word). The proof (m13.sby) asserts o_ok.
module ita_mut_m13_miter
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_prs_pkg::*;
#(
    parameter  bit   EDGE = 1'b0,                      // the Edge-switch, else Lab-min
    localparam cfg_t CFG  = EDGE ? CFG_EDGE : CFG_LAB
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_vld,
    input  logic      [CFG.CORE_W-1:0] i_data,
    input  core_ctl_t                  i_ctl,
    input  logic                       i_adv,
    input  logic                       i_hmask,
    output logic                       o_ok
);
  prs_rec_t g_rec;  // record of the RTL as written
  prs_rec_t m_rec;  // of the mutated copy
  prs_rec_t g_cmp;
  prs_rec_t m_cmp;
  // The proof's only initial value: reset is forced in the first cycle, the comparison starts
  // in the second. Every other register of both copies starts from any value.
  logic     started_r = 1'b0;
  logic     rst_n;
  logic     adv;

  assign rst_n = i_rst_n && started_r;
  assign adv   = i_adv && i_vld;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  ita_prs_in #(
      .CFG(CFG)
  ) u_gold (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_vld  (i_vld),
      .i_data (i_data),
      .i_ctl  (i_ctl),
      .i_adv  (adv),
      .i_hmask(i_hmask),
      .o_rec  (g_rec)
  );

  ita_prs_in_gate #(
      .CFG(CFG)
  ) u_gate (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_vld  (i_vld),
      .i_data (i_data),
      .i_ctl  (i_ctl),
      .i_adv  (adv),
      .i_hmask(i_hmask),
      .o_rec  (m_rec)
  );

  always_comb begin
    g_cmp = g_rec;
    m_cmp = m_rec;
    if (!g_rec.t.act) begin
      g_cmp.t = '0;
      m_cmp.t = '0;
    end
  end

  assign o_ok = !started_r || (g_cmp == m_cmp);
endmodule
