+incdir+.
ita_tb_ctl_axi_if.sv
ita_tb_ctl_core_if.sv
ita_tb_ctl_pkg.sv
ita_tb_ctl.sv
