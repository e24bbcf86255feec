// ita_rr_arb_fv: formal wrapper of the round-robin arbiter ita_rr_arb.
//
// Function: instantiates ita_rr_arb with free inputs and states its contract as properties,
// each one clocked 'assert property' of a single expression, so that the same text is read
// by the proof (SymbiYosys) and run as concurrent SVA in Verilator (dv/tb/common_fv):
//   p_onehot     o_gnt has at most one bit set
//   p_subset     o_gnt only grants requesters
//   p_any        a request is always granted; o_gnt_vld is the OR of the requests
//   p_idx        o_gnt_idx is the index of the granted bit
//   p_order      the grant is the first requester after the last one taken (reference
//                pointer of this wrapper), so the priority pointer moves only on a take
//   p_starve     a requester that keeps requesting sees at most N-1 takes by others
//                before its own (helper counter per requester)
// No assumptions: every input sequence is legal.
module ita_rr_arb_fv #(
    parameter int unsigned N  = 4,
    parameter int unsigned IW = (N > 1) ? $clog2(N) : 1
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic [N-1:0] i_req,
    input logic         i_take
);

  localparam int unsigned CW = $clog2(N + 1);

`ifdef FORMAL
  // The proof starts in reset; from then on reset may come at any time.
  logic fv_first_r = 1'b1;
  always_ff @(posedge i_clk) fv_first_r <= 1'b0;
  a_start_in_reset :
  assume property (@(posedge i_clk) !fv_first_r || !i_rst_n);
`endif

  logic [ N-1:0] gnt;
  logic [IW-1:0] gnt_idx;
  logic          gnt_vld;

  ita_rr_arb #(
      .N (N),
      .IW(IW)
  ) u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (i_req),
      .i_take   (i_take),
      .o_gnt    (gnt),
      .o_gnt_idx(gnt_idx),
      .o_gnt_vld(gnt_vld)
  );

  // Reference pointer: the requester taken last (N-1 after reset, so the search starts at 0).
  logic [IW-1:0] last_r;
  logic [ N-1:0] exp_gnt;
  logic          took;

  assign took = i_take && gnt_vld;

  always_comb begin : p_exp
    int unsigned k;
    exp_gnt = '0;
    for (int unsigned s = N; s >= 1; s--) begin
      k = 32'(last_r) + s;
      if (k >= N) k = k - N;
      if (i_req[k]) exp_gnt = N'(1) << k;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= IW'(N - 1);
    end else if (took) begin
      last_r <= gnt_idx;
    end
  end

  // Helper counters: takes by other requesters while requester i waits.
  logic [N-1:0][CW-1:0] wait_r;

  for (genvar i = 0; i < N; i++) begin : g_wait
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !i_req[i] || (took && gnt[i])) begin
        wait_r[i] <= '0;
      end else if (took) begin
        wait_r[i] <= wait_r[i] + 1'b1;
      end
    end

    p_starve :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wait_r[i]) <= N - 1);

    // The bound is reached: the proof's bound is tight, not vacuous.
    c_wait_max :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wait_r[i]) == N - 1);
  end

  p_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (gnt & (gnt - 1'b1)) == '0);

  p_subset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (gnt & ~i_req) == '0);

  p_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (gnt_vld == (i_req != '0)) && ((i_req == '0) || (gnt != '0)));

  p_idx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !gnt_vld || (gnt == (N'(1) << gnt_idx)));

  p_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gnt == exp_gnt);

endmodule : ita_rr_arb_fv
