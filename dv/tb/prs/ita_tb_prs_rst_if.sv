// ita_tb_prs_rst_if: reset of the parser testbench, driven by the test (reset under traffic).
interface ita_tb_prs_rst_if (
    input logic clk
);
  logic rst_n;  // synchronous active-low reset of the parser
endinterface : ita_tb_prs_rst_if
