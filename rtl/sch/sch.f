ita_sch_pkg.sv
ita_sch_shaper.sv
ita_sch_sp_group.sv
ita_sch_dwrr.sv
ita_sch_qlevel.sv
ita_sch_ta.sv
ita_sch.sv
