// ita_acl_clk_gate: integrated clock gate, technology wrapper (one per slot of the ACL's
// slot array, whose storage flops are written only by a commit).
//
// Function: o_gclk follows i_clk in every cycle whose i_en is 1 at the rising edge; i_en
// comes from flops of the i_clk domain (it changes after the rising edge only). For the
// ASAP7 flow (ITA_ASAP7) the platform's integrated clock-gate cell; otherwise a model with
// the enable sampled at the falling edge, when the clock is low, and an AND (no latch).
// Latency: none; the gated flops see the rising edge of the same cycle.
// Handshakes: none.
module ita_acl_clk_gate (
    // Clock and enable
    input  logic i_clk,
    input  logic i_en,
    // Gated clock
    output logic o_gclk
);

`ifdef ITA_ASAP7
  ICGx1_ASAP7_75t_R u_icg (
      .GCLK(o_gclk),
      .ENA (i_en),
      .SE  (1'b0),
      .CLK (i_clk)
  );
`else
  logic en_low_r;  // the enable as it stands while the clock is low

  always_ff @(negedge i_clk) begin
    en_low_r <= i_en;
  end

  assign o_gclk = i_clk && en_low_r;
`endif

endmodule : ita_acl_clk_gate
