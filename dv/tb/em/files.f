+incdir+.
ita_tb_em_if.sv
ita_tb_em_pkg.sv
ita_tb_em.sv
