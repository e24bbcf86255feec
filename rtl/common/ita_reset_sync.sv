// ita_reset_sync: reset synchronizer of one clock domain.
//
// Function: o_rst_n asserts (low) as soon as i_rst_n asserts, without a clock, and releases
// two i_clk cycles after i_rst_n releases, synchronously to i_clk. Every other register of
// the domain uses o_rst_n as a synchronous reset; this cell is the only place where a reset
// acts asynchronously, so that a domain whose clock is stopped still enters reset.
// Latency: release after two i_clk edges.
// Handshakes: none.
module ita_reset_sync (
    input  logic i_clk,
    input  logic i_rst_n,  // asynchronous, active low
    output logic o_rst_n   // synchronous release, active low
);

  logic [1:0] sync_r;

  always_ff @(posedge i_clk or negedge i_rst_n) begin
    if (!i_rst_n) begin
      sync_r <= 2'b00;
    end else begin
      sync_r <= {sync_r[0], 1'b1};
    end
  end

  assign o_rst_n = sync_r[1];

endmodule : ita_reset_sync
