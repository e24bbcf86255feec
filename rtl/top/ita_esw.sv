// ita_esw: top level of the Itasca-ESW shared-buffer switch pipeline.
//
// Function: eight (CFG.NPORTS) MAC-client ports in each direction, a CPU inject and trap
// port pair, an AXI4-Lite control slave and one level interrupt, around the core pipeline
// ING -> PRS -> EM/RSV -> BM -> QM <-> SCH -> PED (specification, "Architecture").
// Clock domains: i_core_clk (pipeline, register file), i_rx_clk[p] and i_tx_clk[p] (MAC
// ports), i_ctrl_clk (AXI4-Lite, CPU ports, interrupt). Every crossing is in a common cell.
// Resets: one active-low input per domain, synchronized inside, used synchronously; they may
// be asserted and released in any order.
// Handshakes: ingress MAC streams have no tready (a receive MAC cannot be stalled); egress,
// CPU and AXI4-Lite streams are valid/ready.
module ita_esw
  import ita_cfg_pkg::*;
  import ita_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE,
    parameter int unsigned AXI_ADDR_W = 16
) (
    // Core clock and reset
    input  logic                        i_core_clk,
    input  logic                        i_core_rst_n,
    // Control clock and reset (AXI4-Lite, CPU ports, interrupt)
    input  logic                        i_ctrl_clk,
    input  logic                        i_ctrl_rst_n,
    // MAC receive clocks and resets, one per port
    input  logic [CFG.NPORTS-1:0]       i_rx_clk,
    input  logic [CFG.NPORTS-1:0]       i_rx_rst_n,
    // MAC transmit clocks and resets, one per port
    input  logic [CFG.NPORTS-1:0]       i_tx_clk,
    input  logic [CFG.NPORTS-1:0]       i_tx_rst_n,
    // Ingress AXI4-Stream per MAC port (rx_clk), no tready
    input  logic [CFG.NPORTS-1:0]       i_rx_tvalid,
    input  logic [CFG.NPORTS-1:0][63:0] i_rx_tdata,
    input  logic [CFG.NPORTS-1:0][ 7:0] i_rx_tkeep,
    input  logic [CFG.NPORTS-1:0]       i_rx_tlast,
    input  logic [CFG.NPORTS-1:0]       i_rx_tuser,
    // Egress AXI4-Stream per MAC port (tx_clk), tuser = abort frame; pause level input
    output logic [CFG.NPORTS-1:0]       o_tx_tvalid,
    input  logic [CFG.NPORTS-1:0]       i_tx_tready,
    output logic [CFG.NPORTS-1:0][63:0] o_tx_tdata,
    output logic [CFG.NPORTS-1:0][ 7:0] o_tx_tkeep,
    output logic [CFG.NPORTS-1:0]       o_tx_tlast,
    output logic [CFG.NPORTS-1:0]       o_tx_tuser,
    input  logic [CFG.NPORTS-1:0]       i_tx_pause,
    // CPU inject AXI4-Stream slave (ctrl_clk); each frame starts with the inject header
    input  logic                        i_inj_tvalid,
    output logic                        o_inj_tready,
    input  logic [          63:0]       i_inj_tdata,
    input  logic [           7:0]       i_inj_tkeep,
    input  logic                        i_inj_tlast,
    // CPU trap AXI4-Stream master (ctrl_clk); each frame starts with the trap header
    output logic                        o_trap_tvalid,
    input  logic                        i_trap_tready,
    output logic [          63:0]       o_trap_tdata,
    output logic [           7:0]       o_trap_tkeep,
    output logic                        o_trap_tlast,
    output logic                        o_trap_tuser,
    // AXI4-Lite control slave (ctrl_clk)
    input  logic                        i_axi_awvalid,
    output logic                        o_axi_awready,
    input  logic [AXI_ADDR_W-1:0]       i_axi_awaddr,
    input  logic [           2:0]       i_axi_awprot,
    input  logic                        i_axi_wvalid,
    output logic                        o_axi_wready,
    input  logic [          31:0]       i_axi_wdata,
    input  logic [           3:0]       i_axi_wstrb,
    output logic                        o_axi_bvalid,
    input  logic                        i_axi_bready,
    output logic [           1:0]       o_axi_bresp,
    input  logic                        i_axi_arvalid,
    output logic                        o_axi_arready,
    input  logic [AXI_ADDR_W-1:0]       i_axi_araddr,
    input  logic [           2:0]       i_axi_arprot,
    output logic                        o_axi_rvalid,
    input  logic                        i_axi_rready,
    output logic [          31:0]       o_axi_rdata,
    output logic [           1:0]       o_axi_rresp,
    // Interrupt (ctrl_clk), level, active high
    output logic                        o_irq
);

  if (!cfg_check(CFG)) begin : g_cfg_error
    $error("ita_esw: configuration CFG fails cfg_check");
  end

  // The units are instantiated here as they are integrated.

endmodule : ita_esw
