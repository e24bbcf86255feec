ita_ped_pkg.sv
ita_ped_rdctx.sv
ita_ped_hdr.sv
ita_ped_edit.sv
ita_ped_disp.sv
ita_ped_gearbox.sv
ita_ped_tx.sv
ita_ped_eport.sv
ita_ped_nh_ram.sv
ita_ped_txev.sv
ita_ped_side.sv
ita_ped.sv
