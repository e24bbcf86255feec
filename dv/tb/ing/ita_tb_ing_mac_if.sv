// ita_tb_ing_mac_if: one ingress MAC-client AXI4-Stream port of the aggregator testbench
// (rx_clk domain). No tready: a receive MAC cannot be stalled. The driver changes the
// signals after a rising edge of clk.
interface ita_tb_ing_mac_if (
    input logic clk
);
  logic        rst_n;  // port reset (synchronous to clk, active low)
  logic        tvalid;  // a beat is on the bus
  logic [63:0] tdata;  // byte 0 of a beat in bits 7:0
  logic [ 7:0] tkeep;  // contiguous from bit 0, partial only on the last beat
  logic        tlast;  // last beat of a frame
  logic        tuser;  // MAC error, meaningful on the last beat
endinterface : ita_tb_ing_mac_if
