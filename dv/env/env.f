// File list of the class-based environment (dv/env) and the reference model (dv/model), for
// Verilator and slang (-F, paths relative to this file). The includer lists the RTL packages
// first: rtl/pkg/pkg.f, rtl/ctl/ita_regs_pkg.sv and rtl/rsv/ita_rsv_pkg.sv (all in
// rtl/ita_esw.f).
+incdir+../model
+incdir+.
../model/ita_model_pkg.sv
ita_mac_rx_if.sv
ita_mac_tx_if.sv
ita_axis_if.sv
ita_axil_if.sv
ita_clk_rst_if.sv
ita_core_probe_if.sv
ita_env_pkg.sv
