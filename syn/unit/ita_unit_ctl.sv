// ita_unit_ctl: synthesis and timing top of the control unit alone, in the Edge-switch
// configuration (make synth-unit UNIT=ctl) or in Lab-min (ITA_CFG = lab).
//
// Function: instantiates ita_ctl with CFG = CFG_EDGE (CFG_LAB with LAB set); every port of
// the unit is a port of this module, unchanged, so that the unit SDC puts its input and
// output delays on the unit's own ports, each against the clock of its domain. No logic of
// its own.
// Latency and handshakes: those of ita_ctl.
module ita_unit_ctl
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_regs_pkg::*;
  import ita_ctl_pkg::*;
#(
    // LAB = 1: CFG = CFG_LAB instead; set by the flow settings
    parameter  bit   LAB = 1'b0,
    localparam cfg_t CFG = LAB ? CFG_LAB : CFG_EDGE
) (
    // Core clock and reset; control clock and reset
    /* verilator lint_off SYNCASYNCNET */
    input  logic                        i_core_clk,
    input  logic                        i_core_rst_n,
    input  logic                        i_ctrl_clk,
    input  logic                        i_ctrl_rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // AXI4-Lite slave (ctrl_clk)
    input  logic                        i_axi_awvalid,
    output logic                        o_axi_awready,
    input  reg_addr_t                   i_axi_awaddr,
    input  logic      [            2:0] i_axi_awprot,
    input  logic                        i_axi_wvalid,
    output logic                        o_axi_wready,
    input  reg_data_t                   i_axi_wdata,
    input  logic      [            3:0] i_axi_wstrb,
    output logic                        o_axi_bvalid,
    input  logic                        i_axi_bready,
    output logic      [            1:0] o_axi_bresp,
    input  logic                        i_axi_arvalid,
    output logic                        o_axi_arready,
    input  reg_addr_t                   i_axi_araddr,
    input  logic      [            2:0] i_axi_arprot,
    output logic                        o_axi_rvalid,
    input  logic                        i_axi_rready,
    output reg_data_t                   o_axi_rdata,
    output logic      [            1:0] o_axi_rresp,
    // Interrupt (ctrl_clk)
    output logic                        o_irq,
    // Table-access bus (core_clk)
    output ta_req_t                     o_ta_req,
    input  ta_rsp_t                     i_ta_rsp,
    // Interrupt event pulses from the units, init done of the units
    input  logic      [NUM_IRQ_EVT-1:0] i_irq_evt,
    input  logic                        i_init_done,
    // Configuration outputs (core_clk)
    output logic      [ CFG.NPORTS-1:0] o_rx_enable,
    output len_t      [ CFG.NPORTS-1:0] o_max_len,
    output logic      [ CFG.NPORTS-1:0] o_tx_enable,
    output mac_t                        o_router_mac,
    // Core-cycle timestamp
    output ts_t                         o_ts
);

  ita_ctl #(
      .CFG(CFG)
  ) u_ctl (
      .i_core_clk(i_core_clk),
      .i_core_rst_n(i_core_rst_n),
      .i_ctrl_clk(i_ctrl_clk),
      .i_ctrl_rst_n(i_ctrl_rst_n),
      .i_axi_awvalid(i_axi_awvalid),
      .o_axi_awready(o_axi_awready),
      .i_axi_awaddr(i_axi_awaddr),
      .i_axi_awprot(i_axi_awprot),
      .i_axi_wvalid(i_axi_wvalid),
      .o_axi_wready(o_axi_wready),
      .i_axi_wdata(i_axi_wdata),
      .i_axi_wstrb(i_axi_wstrb),
      .o_axi_bvalid(o_axi_bvalid),
      .i_axi_bready(i_axi_bready),
      .o_axi_bresp(o_axi_bresp),
      .i_axi_arvalid(i_axi_arvalid),
      .o_axi_arready(o_axi_arready),
      .i_axi_araddr(i_axi_araddr),
      .i_axi_arprot(i_axi_arprot),
      .o_axi_rvalid(o_axi_rvalid),
      .i_axi_rready(i_axi_rready),
      .o_axi_rdata(o_axi_rdata),
      .o_axi_rresp(o_axi_rresp),
      .o_irq(o_irq),
      .o_ta_req(o_ta_req),
      .i_ta_rsp(i_ta_rsp),
      .i_irq_evt(i_irq_evt),
      .i_init_done(i_init_done),
      .o_rx_enable(o_rx_enable),
      .o_max_len(o_max_len),
      .o_tx_enable(o_tx_enable),
      .o_router_mac(o_router_mac),
      .o_ts(o_ts)
  );

endmodule : ita_unit_ctl
