// ita_tb_ctl_axi_if: AXI4-Lite signals between the test's master and ita_ctl (ctrl_clk).
// The master drives on the falling edge and samples in the stable half-cycle before the
// rising edge, so that no sample races a register update.
interface ita_tb_ctl_axi_if (
    input logic clk
);
  logic          rst_n;
  logic          awvalid;
  logic          awready;
  logic   [15:0] awaddr;
  logic          wvalid;
  logic          wready;
  logic   [31:0] wdata;
  logic   [ 3:0] wstrb;
  logic          bvalid;
  logic          bready;
  logic   [ 1:0] bresp;
  logic          arvalid;
  logic          arready;
  logic   [15:0] araddr;
  logic          rvalid;
  logic          rready;
  logic   [31:0] rdata;
  logic   [ 1:0] rresp;
  logic          irq;
  longint        cyc;  // ctrl_clk cycles since time zero
  logic          rsp_probe;  // the front end's answer pulse from the answer synchronizer
endinterface : ita_tb_ctl_axi_if
