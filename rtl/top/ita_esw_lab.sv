// ita_esw_lab: Itasca-ESW in the Lab-min configuration (4 ports, 128-bit core, 16 KiB).
//
// Function: elaborates ita_esw with ita_cfg_pkg::CFG_LAB; ports as ita_esw.
module ita_esw_lab
  import ita_cfg_pkg::*;
#(
    parameter int unsigned AXI_ADDR_W = 16,
    localparam int unsigned P = CFG_LAB.NPORTS
) (
    input  logic                        i_core_clk,
    input  logic                        i_core_rst_n,
    input  logic                        i_ctrl_clk,
    input  logic                        i_ctrl_rst_n,
    input  logic [         P-1:0]       i_rx_clk,
    input  logic [         P-1:0]       i_rx_rst_n,
    input  logic [         P-1:0]       i_tx_clk,
    input  logic [         P-1:0]       i_tx_rst_n,
    input  logic [         P-1:0]       i_rx_tvalid,
    input  logic [         P-1:0][63:0] i_rx_tdata,
    input  logic [         P-1:0][ 7:0] i_rx_tkeep,
    input  logic [         P-1:0]       i_rx_tlast,
    input  logic [         P-1:0]       i_rx_tuser,
    output logic [         P-1:0]       o_tx_tvalid,
    input  logic [         P-1:0]       i_tx_tready,
    output logic [         P-1:0][63:0] o_tx_tdata,
    output logic [         P-1:0][ 7:0] o_tx_tkeep,
    output logic [         P-1:0]       o_tx_tlast,
    output logic [         P-1:0]       o_tx_tuser,
    input  logic [         P-1:0]       i_tx_pause,
    input  logic                        i_inj_tvalid,
    output logic                        o_inj_tready,
    input  logic [          63:0]       i_inj_tdata,
    input  logic [           7:0]       i_inj_tkeep,
    input  logic                        i_inj_tlast,
    output logic                        o_trap_tvalid,
    input  logic                        i_trap_tready,
    output logic [          63:0]       o_trap_tdata,
    output logic [           7:0]       o_trap_tkeep,
    output logic                        o_trap_tlast,
    output logic                        o_trap_tuser,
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
    output logic                        o_irq
);


  ita_esw #(
      .CFG       (CFG_LAB),
      .AXI_ADDR_W(AXI_ADDR_W)
  ) u_esw (
      .*
  );

endmodule : ita_esw_lab
