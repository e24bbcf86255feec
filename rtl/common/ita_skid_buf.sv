// ita_skid_buf: registered valid/ready slice of two entries.
//
// Function: passes W-bit items from the input to the output handshake at one per cycle, with
// every output driven by a register and no combinational path from i_ready to o_ready.
// Handshakes: valid/ready on both sides; an offered item is held stable until taken.
// Latency: one cycle.
module ita_skid_buf #(
    parameter int unsigned W = 32
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    // Input
    input  logic         i_valid,
    output logic         o_ready,
    input  logic [W-1:0] i_data,
    // Output
    output logic         o_valid,
    input  logic         i_ready,
    output logic [W-1:0] o_data
);

  if (W < 1) begin : g_param_error
    $error("ita_skid_buf: W must be at least 1");
  end

  logic         out_vld_r;
  logic [W-1:0] out_data_r;
  logic         skid_vld_r;
  logic [W-1:0] skid_data_r;
  logic         in_take;
  logic         out_take;

  assign o_ready  = ~skid_vld_r;
  assign in_take  = i_valid & o_ready;
  assign out_take = out_vld_r & i_ready;
  assign o_valid  = out_vld_r;
  assign o_data   = out_data_r;

  // Output register: refilled from the skid entry first, then from the input.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_vld_r  <= 1'b0;
      skid_vld_r <= 1'b0;
    end else begin
      if (!out_vld_r || out_take) begin
        out_vld_r <= skid_vld_r | in_take;
      end
      if (skid_vld_r && (!out_vld_r || out_take)) begin
        skid_vld_r <= 1'b0;
      end else if (in_take && out_vld_r && !out_take) begin
        skid_vld_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!out_vld_r || out_take) begin
      if (skid_vld_r) begin
        out_data_r <= skid_data_r;
      end else if (in_take) begin
        out_data_r <= i_data;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    // The input is taken only while the skid entry is empty; it parks there when the output
    // register is full and not being emptied.
    if (in_take && out_vld_r && !out_take) begin
      skid_data_r <= i_data;
    end
  end

  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ))
  else $error("ita_skid_buf: output changed while not taken");

endmodule : ita_skid_buf
