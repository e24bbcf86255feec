+incdir+.
../../rtl/ctl/ita_regs_pkg.sv
../../rtl/rsv/ita_rsv_pkg.sv
-F ../env/env.f
ita_core_bus_if.sv
ita_prs_res_if.sv
ita_dv_pkg.sv
