// ita_tb_cc_skid_if: signals between the skid-buffer test and ita_skid_buf.
interface ita_tb_cc_skid_if #(
    parameter int unsigned W = 16
) (
    input logic clk
);
  logic           rst_n;
  logic           i_valid;
  logic           o_ready;
  logic   [W-1:0] i_data;
  logic           o_valid;
  logic           i_ready;
  logic   [W-1:0] o_data;
  longint         cyc;
endinterface : ita_tb_cc_skid_if
