// ita_core_bus_if: one core bus (ING to PRS to BM) of the testbench, sized for the widest core.
//
// Function: carries core words beside their core_ctl_t record under valid/ready. The data
// field is MAX_CORE_B bytes wide; a configuration with a narrower core uses the low bytes and
// the testbench connects only those. Byte i of the word is bits 8*i+7:8*i, lane l is bytes
// 8*l to 8*l+7 (specification, "Interfaces between units", core bus).
// Handshake: a word moves at a rising edge of clk with vld and rdy both high; vld and the word
// are held until then.
interface ita_core_bus_if (
    input logic clk
);
  import ita_pkg::*;

  logic                                      vld;  // a word is on the bus
  logic                                      rdy;  // the receiver takes it
  logic      [8*ita_cfg_pkg::MAX_CORE_B-1:0] data;  // the word
  core_ctl_t                                 ctl;  // its control record
  longint                                    cyc;  // cycle count of clk (testbench)
endinterface : ita_core_bus_if
