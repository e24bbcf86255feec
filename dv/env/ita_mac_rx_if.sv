// ita_mac_rx_if: one ingress MAC-client AXI4-Stream port (rx_clk domain) of the testbench.
//
// Function: carries the receive stream from the testbench MAC model into the switch. There is
// no tready: a receive MAC cannot be stalled. The driver changes the signals after a rising
// edge of clk; the switch samples them at the next one.
interface ita_mac_rx_if (
    input logic clk
);
  logic        tvalid;  // a beat is on the bus
  logic [63:0] tdata;  // byte 0 of a beat in bits 7:0
  logic [ 7:0] tkeep;  // contiguous from bit 0, partial only on the last beat
  logic        tlast;  // last beat of a frame
  logic        tuser;  // MAC error, meaningful on the last beat

  // The receive bus does not carry an X while valid.
  a_known :
  assert property (@(posedge clk) tvalid |-> !$isunknown({tdata, tkeep, tlast, tuser}));
endinterface : ita_mac_rx_if
