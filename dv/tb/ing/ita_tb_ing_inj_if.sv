// ita_tb_ing_inj_if: CPU inject AXI4-Stream (ctrl_clk domain) of the aggregator testbench.
// A beat moves at a rising edge of clk with tvalid and tready high.
interface ita_tb_ing_inj_if (
    input logic clk
);
  logic        rst_n;
  logic        tvalid;
  logic        tready;
  logic [63:0] tdata;
  logic [ 7:0] tkeep;
  logic        tlast;
endinterface : ita_tb_ing_inj_if
