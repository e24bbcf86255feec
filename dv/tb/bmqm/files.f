+incdir+.
ita_tb_bmqm_if.sv
ita_tb_bmqm_probe.sv
ita_tb_bmqm_pkg.sv
ita_tb_bmqm.sv
