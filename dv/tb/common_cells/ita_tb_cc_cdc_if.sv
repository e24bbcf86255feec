// ita_tb_cc_cdc_if: signals between the handshake-synchronizer test and ita_cdc_handshake.
interface ita_tb_cc_cdc_if #(
    parameter int unsigned W = 24
) (
    input logic src_clk,
    input logic dst_clk
);
  logic         src_rst_n;
  logic         dst_rst_n;
  logic         src_vld;
  logic         src_rdy;
  logic [W-1:0] src_data;
  logic         dst_vld;
  logic [W-1:0] dst_data;
endinterface : ita_tb_cc_cdc_if
