// ita_tap_reg: register of a one-cycle record tap (a packet-trace tap) with N sources.
//
// Function: o_vld is high in the cycle after a cycle in which any i_vld is; o_rec is then the
// record of the lowest-numbered source valid in that cycle (source 0 first). The valid bit
// is control and reset; the record is a datapath register with an enable (it keeps the last
// record taken while o_vld is low).
// Latency: one cycle.
// Handshakes: none; a record is offered for one cycle and taken without back-pressure. A
// user whose sources may meet in one cycle keeps the others itself (only one leaves).
module ita_tap_reg #(
    parameter int unsigned W = 8,  // record bits, the valid bit not included
    parameter int unsigned N = 1   // sources
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    // Sources
    input  logic [N-1:0]        i_vld,
    input  logic [N-1:0][W-1:0] i_rec,
    // Registered tap
    output logic                o_vld,
    output logic [W-1:0]        o_rec
);

  if (W < 1 || N < 1) begin : g_param_error
    $error("ita_tap_reg: W and N must be at least 1");
  end

  logic         vld_r;
  logic [W-1:0] rec_r;
  logic [W-1:0] rec_sel;

  // The record of the lowest-numbered valid source.
  always_comb begin
    rec_sel = i_rec[N-1];
    for (int i = int'(N) - 2; i >= 0; i--) begin
      if (i_vld[i]) begin
        rec_sel = i_rec[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vld_r <= 1'b0;
    end else begin
      vld_r <= |i_vld;
    end
  end

  always_ff @(posedge i_clk) begin
    if (|i_vld) begin
      rec_r <= rec_sel;
    end
  end

  assign o_vld = vld_r;
  assign o_rec = rec_r;

endmodule : ita_tap_reg
