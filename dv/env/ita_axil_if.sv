// ita_axil_if: the 32-bit AXI4-Lite control bus (ctrl_clk domain) between the testbench
// master and the switch's control slave, and the switch's interrupt output (irq, a level in
// the same clock domain).
//
// Handshakes: each of the five channels moves on a rising edge with valid and ready high; a
// valid, once raised, holds its payload until ready (checked here for both sides).
interface ita_axil_if (
    input logic clk
);
  localparam int unsigned ADDR_W = 16;
  logic              awvalid;
  logic              awready;
  logic [ADDR_W-1:0] awaddr;
  logic [       2:0] awprot;
  logic              wvalid;
  logic              wready;
  logic [      31:0] wdata;
  logic [       3:0] wstrb;
  logic              bvalid;
  logic              bready;
  logic [       1:0] bresp;
  logic              arvalid;
  logic              arready;
  logic [ADDR_W-1:0] araddr;
  logic [       2:0] arprot;
  logic              rvalid;
  logic              rready;
  logic [      31:0] rdata;
  logic [       1:0] rresp;
  logic              rst_n;  // the control-domain reset as the testbench drives it
  logic              irq;  // o_irq of the switch (level, active high)

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb}
  ));
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      araddr
  ));
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rdata, rresp}
  ));
endinterface : ita_axil_if
