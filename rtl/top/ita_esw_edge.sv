// ita_esw_edge: Itasca-ESW in the Edge-switch configuration (8x25G, 512-bit core, 1 MiB).
//
// Function: elaborates ita_esw with ita_cfg_pkg::CFG_EDGE; ports as ita_esw.
// Latency and handshakes: as ita_esw.
module ita_esw_edge
  import ita_cfg_pkg::*;
  import ita_pkg::*;
#(
    parameter int unsigned AXI_ADDR_W = 16,
    localparam int unsigned P = CFG_EDGE.NPORTS
) (
    // Core clock and reset
    input  logic                                  i_core_clk,
    input  logic                                  i_core_rst_n,
    // Control clock and reset (AXI4-Lite, CPU ports, interrupt)
    input  logic                                  i_ctrl_clk,
    input  logic                                  i_ctrl_rst_n,
    // MAC receive and transmit clocks and resets, one per port
    input  logic [         P-1:0]                 i_rx_clk,
    input  logic [         P-1:0]                 i_rx_rst_n,
    input  logic [         P-1:0]                 i_tx_clk,
    input  logic [         P-1:0]                 i_tx_rst_n,
    // Ingress AXI4-Stream per MAC port (rx_clk), no tready
    input  logic [         P-1:0]                 i_rx_tvalid,
    input  logic [         P-1:0][MAC_DATA_W-1:0] i_rx_tdata,
    input  logic [         P-1:0][MAC_KEEP_W-1:0] i_rx_tkeep,
    input  logic [         P-1:0]                 i_rx_tlast,
    input  logic [         P-1:0]                 i_rx_tuser,
    // Egress AXI4-Stream per MAC port (tx_clk), tuser = abort frame; pause level input
    output logic [         P-1:0]                 o_tx_tvalid,
    input  logic [         P-1:0]                 i_tx_tready,
    output logic [         P-1:0][MAC_DATA_W-1:0] o_tx_tdata,
    output logic [         P-1:0][MAC_KEEP_W-1:0] o_tx_tkeep,
    output logic [         P-1:0]                 o_tx_tlast,
    output logic [         P-1:0]                 o_tx_tuser,
    input  logic [         P-1:0]                 i_tx_pause,
    // CPU inject AXI4-Stream slave (ctrl_clk)
    input  logic                                  i_inj_tvalid,
    output logic                                  o_inj_tready,
    input  logic [MAC_DATA_W-1:0]                 i_inj_tdata,
    input  logic [MAC_KEEP_W-1:0]                 i_inj_tkeep,
    input  logic                                  i_inj_tlast,
    // CPU trap AXI4-Stream master (ctrl_clk)
    output logic                                  o_trap_tvalid,
    input  logic                                  i_trap_tready,
    output logic [MAC_DATA_W-1:0]                 o_trap_tdata,
    output logic [MAC_KEEP_W-1:0]                 o_trap_tkeep,
    output logic                                  o_trap_tlast,
    output logic                                  o_trap_tuser,
    // AXI4-Lite control slave (ctrl_clk)
    input  logic                                  i_axi_awvalid,
    output logic                                  o_axi_awready,
    input  logic [AXI_ADDR_W-1:0]                 i_axi_awaddr,
    input  logic [           2:0]                 i_axi_awprot,
    input  logic                                  i_axi_wvalid,
    output logic                                  o_axi_wready,
    input  logic [          31:0]                 i_axi_wdata,
    input  logic [           3:0]                 i_axi_wstrb,
    output logic                                  o_axi_bvalid,
    input  logic                                  i_axi_bready,
    output logic [           1:0]                 o_axi_bresp,
    input  logic                                  i_axi_arvalid,
    output logic                                  o_axi_arready,
    input  logic [AXI_ADDR_W-1:0]                 i_axi_araddr,
    input  logic [           2:0]                 i_axi_arprot,
    output logic                                  o_axi_rvalid,
    input  logic                                  i_axi_rready,
    output logic [          31:0]                 o_axi_rdata,
    output logic [           1:0]                 o_axi_rresp,
    // Interrupt (ctrl_clk), level, active high
    output logic                                  o_irq
);

  // The control slave decodes the register map's address bits, ita_regs_pkg::REG_ADDR_W.
  if (AXI_ADDR_W != ita_regs_pkg::REG_ADDR_W) begin : g_param_error
    $error("ita_esw_edge: AXI_ADDR_W must equal ita_regs_pkg::REG_ADDR_W");
  end

  ita_esw #(
      .CFG       (CFG_EDGE),
      .AXI_ADDR_W(AXI_ADDR_W)
  ) u_esw (
      .i_core_clk   (i_core_clk),
      .i_core_rst_n (i_core_rst_n),
      .i_ctrl_clk   (i_ctrl_clk),
      .i_ctrl_rst_n (i_ctrl_rst_n),
      .i_rx_clk     (i_rx_clk),
      .i_rx_rst_n   (i_rx_rst_n),
      .i_tx_clk     (i_tx_clk),
      .i_tx_rst_n   (i_tx_rst_n),
      .i_rx_tvalid  (i_rx_tvalid),
      .i_rx_tdata   (i_rx_tdata),
      .i_rx_tkeep   (i_rx_tkeep),
      .i_rx_tlast   (i_rx_tlast),
      .i_rx_tuser   (i_rx_tuser),
      .o_tx_tvalid  (o_tx_tvalid),
      .i_tx_tready  (i_tx_tready),
      .o_tx_tdata   (o_tx_tdata),
      .o_tx_tkeep   (o_tx_tkeep),
      .o_tx_tlast   (o_tx_tlast),
      .o_tx_tuser   (o_tx_tuser),
      .i_tx_pause   (i_tx_pause),
      .i_inj_tvalid (i_inj_tvalid),
      .o_inj_tready (o_inj_tready),
      .i_inj_tdata  (i_inj_tdata),
      .i_inj_tkeep  (i_inj_tkeep),
      .i_inj_tlast  (i_inj_tlast),
      .o_trap_tvalid(o_trap_tvalid),
      .i_trap_tready(i_trap_tready),
      .o_trap_tdata (o_trap_tdata),
      .o_trap_tkeep (o_trap_tkeep),
      .o_trap_tlast (o_trap_tlast),
      .o_trap_tuser (o_trap_tuser),
      .i_axi_awvalid(i_axi_awvalid),
      .o_axi_awready(o_axi_awready),
      .i_axi_awaddr (i_axi_awaddr),
      .i_axi_awprot (i_axi_awprot),
      .i_axi_wvalid (i_axi_wvalid),
      .o_axi_wready (o_axi_wready),
      .i_axi_wdata  (i_axi_wdata),
      .i_axi_wstrb  (i_axi_wstrb),
      .o_axi_bvalid (o_axi_bvalid),
      .i_axi_bready (i_axi_bready),
      .o_axi_bresp  (o_axi_bresp),
      .i_axi_arvalid(i_axi_arvalid),
      .o_axi_arready(o_axi_arready),
      .i_axi_araddr (i_axi_araddr),
      .i_axi_arprot (i_axi_arprot),
      .o_axi_rvalid (o_axi_rvalid),
      .i_axi_rready (i_axi_rready),
      .o_axi_rdata  (o_axi_rdata),
      .o_axi_rresp  (o_axi_rresp),
      .o_irq        (o_irq)
  );

endmodule : ita_esw_edge
