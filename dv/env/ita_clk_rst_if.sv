// ita_clk_rst_if: the resets of every clock domain, driven by the test, the core clock for
// the test's cycle counting and watchdog, and the core clock hold.
//
// The tests assert and release the resets in any order and at any time (the specification,
// "Clocks, resets, crossings"); the testbench top connects them to the switch.
// core_hold: while set, the testbench top stops the core clock at its low phase (the port and
// control clocks run on). The parser burst measurement uses it to fill the ingress FIFOs from
// the MAC side and release them at once; core_cycle does not advance meanwhile.
interface ita_clk_rst_if (
    input logic core_clk,
    input logic ctrl_clk
);
  logic                              core_rst_n;
  logic                              ctrl_rst_n;
  // Sized for the largest configuration; the testbench top connects the configured ports.
  logic [ita_cfg_pkg::MAX_PORTS-1:0] rx_rst_n;
  logic [ita_cfg_pkg::MAX_PORTS-1:0] tx_rst_n;
  logic [                      63:0] core_cycle;  // core clock cycles since time 0
  logic                              core_hold;  // 1 = core clock stopped (testbench only)

  initial core_cycle = '0;
  initial core_hold = 1'b0;
  always @(posedge core_clk) core_cycle <= core_cycle + 64'd1;
endinterface : ita_clk_rst_if
