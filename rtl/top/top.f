ita_esw_trc.sv
ita_esw.sv
ita_esw_edge.sv
ita_esw_lab.sv
