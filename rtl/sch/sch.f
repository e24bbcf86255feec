ita_sch_pkg.sv
ita_sch_sp_group.sv
ita_sch_qlevel.sv
ita_sch.sv
