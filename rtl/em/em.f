ita_em_pkg.sv
ita_em_store.sv
ita_em_table.sv
ita_em_cam.sv
ita_em_access.sv
ita_em_learn.sv
ita_em_mnt.sv
ita_em.sv
