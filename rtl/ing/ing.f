ita_ing_pkg.sv
ita_ing_wr.sv
ita_ing_port.sv
ita_ing_inj.sv
ita_ing_pf.sv
ita_ing_pick.sv
ita_ing_rdr.sv
ita_ing_pack.sv
ita_ing_evt.sv
ita_ing_tbl.sv
ita_ing.sv
