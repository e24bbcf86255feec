+incdir+.
ita_tb_sch_if.sv
ita_tb_sch_pkg.sv
ita_tb_sch.sv
