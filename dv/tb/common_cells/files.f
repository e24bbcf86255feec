+incdir+.
ita_tb_cc_skid_if.sv
ita_tb_cc_rfifo_if.sv
ita_tb_cc_cdc_if.sv
ita_tb_cc_ram_if.sv
ita_tb_common_cells_pkg.sv
ita_tb_common_cells.sv
