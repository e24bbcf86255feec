// ita_tb_probe: every hierarchical reference of the top-level testbench into the switch, in
// one place. It drives ita_core_probe_if from the parser's input and result ports, the
// exact-match engine's lookup input, the resolver's descriptor output and the dispatcher's
// egress FIFO write strobes. Every reference is read only. A renamed
// instance or signal breaks the build here, not a measurement.
module ita_tb_probe #(
    parameter ita_cfg_pkg::cfg_t CFG = ita_cfg_pkg::CFG_EDGE
) (
    ita_core_probe_if pif
);
  localparam int unsigned NP = ita_cfg_pkg::all_ports(CFG);
  localparam int unsigned DATA_W = 8 * ita_cfg_pkg::MAX_CORE_B;
  localparam int unsigned PORTS = ita_cfg_pkg::MAX_PORTS + 1;

  // Parser input: the core bus from the ingress aggregator
  assign pif.prs_vld = ita_tb_top.u_dut.u_prs.i_vld;
  assign pif.prs_rdy = ita_tb_top.u_dut.u_prs.o_rdy;
  assign pif.prs_ctl = ita_tb_top.u_dut.u_prs.i_ctl;
  assign pif.prs_data = DATA_W'(ita_tb_top.u_dut.u_prs.i_data);
  // Parse result and packet descriptor
  assign pif.res_vld = ita_tb_top.u_dut.u_prs.o_res_vld;
  assign pif.desc_vld = ita_tb_top.u_dut.u_rsv.o_desc_vld;
  // Lookups into the exact-match engine
  assign pif.lkp_vld = ita_tb_top.u_dut.u_em.i_lkp_vld;
  // Dispatcher writes into the core-side egress FIFOs, one strobe per port (CPU port last)
  assign pif.ef_wr = PORTS'(ita_tb_top.u_dut.u_ped.u_disp.o_wvalid);
endmodule : ita_tb_probe
