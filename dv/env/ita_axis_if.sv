// ita_axis_if: a 64-bit AXI4-Stream with tready (ctrl_clk domain), used for the CPU inject
// stream (testbench to switch) and the CPU trap stream (switch to testbench).
//
// Handshake: a beat moves on a rising edge of clk with tvalid and tready high. The side that
// drives tvalid holds the beat until it is taken.
interface ita_axis_if (
    input logic clk
);
  logic        tvalid;
  logic        tready;
  logic [63:0] tdata;
  logic [ 7:0] tkeep;
  logic        tlast;
  logic        tuser;  // trap stream: abort; unused on the inject stream
  logic        rst_n;  // the control-domain reset as the testbench drives it

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
      {tdata, tkeep, tlast}
  ));
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown(
      {tdata, tkeep, tlast}
  ));
endinterface : ita_axis_if
