+incdir+.
ita_tb_common_afifo_pkg.sv
ita_tb_common_afifo.sv
