+incdir+.
ita_tb_ped_if.sv
ita_tb_ped_mac_if.sv
ita_tb_ped_pkg.sv
ita_tb_ped.sv
