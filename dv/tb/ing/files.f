+incdir+.
ita_tb_ing_mac_if.sv
ita_tb_ing_inj_if.sv
ita_tb_ing_cfg_if.sv
ita_tb_ing_ta_if.sv
ita_tb_ing_pkg.sv
ita_tb_ing.sv
