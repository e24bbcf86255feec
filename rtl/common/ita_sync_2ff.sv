// ita_sync_2ff: two-flop synchronizer for a level (or each bit of a vector of independent
// levels) entering the i_clk domain.
//
// Function: o_q follows i_d two i_clk cycles later. Bits are synchronized independently, so
// a multi-bit value that changes in more than one bit at once must not use this cell (use
// ita_cdc_handshake or a gray-coded value).
// Latency: two i_clk cycles (up to three from the source edge).
// Reset: synchronous, o_q = RST_VAL.
module ita_sync_2ff #(
    parameter int unsigned W = 1,
    parameter logic [W-1:0] RST_VAL = '0
) (
    // Destination clock and its synchronous reset
    input  logic         i_clk,
    input  logic         i_rst_n,
    // Level from the source domain, and the synchronized level
    input  logic [W-1:0] i_d,
    output logic [W-1:0] o_q
);

  if (W < 1) begin : g_param_error
    $error("ita_sync_2ff: W must be at least 1");
  end

  logic [W-1:0] meta_r;
  logic [W-1:0] sync_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_r <= RST_VAL;
      sync_r <= RST_VAL;
    end else begin
      meta_r <= i_d;
      sync_r <= meta_r;
    end
  end

  assign o_q = sync_r;

endmodule : ita_sync_2ff
