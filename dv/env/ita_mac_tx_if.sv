// ita_mac_tx_if: one egress MAC-client AXI4-Stream port (tx_clk domain) of the testbench.
//
// Function: carries the transmit stream from the switch to the testbench MAC model, with the
// MAC's tready and its pause level (1 = do not start a new frame). The monitor drives tready
// and pause after a rising edge of clk and samples the beat on the rising edge.
interface ita_mac_tx_if (
    input logic clk
);
  logic        tvalid;  // a beat is on the bus
  logic        tready;  // the MAC takes the beat
  logic [63:0] tdata;  // byte 0 of a beat in bits 7:0
  logic [ 7:0] tkeep;  // contiguous from bit 0, partial only on the last beat
  logic        tlast;  // last beat of a frame
  logic        tuser;  // abort: the MAC sends this frame with a bad FCS
  logic        pause;  // level from the MAC: do not start a new frame
  logic        rst_n;  // the port's transmit reset as the testbench drives it

  // AXI4-Stream: a beat offered and not taken stays unchanged until it is taken.
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
      {tdata, tkeep, tlast, tuser}
  ));
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown(
      {tdata, tkeep, tlast, tuser}
  ));
endinterface : ita_mac_tx_if
