+incdir+.
ita_tb_lpm_if.sv
ita_tb_lpm_pkg.sv
ita_tb_lpm.sv
