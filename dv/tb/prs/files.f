+incdir+.
ita_tb_prs_rst_if.sv
ita_tb_prs_probe_if.sv
ita_tb_prs_pkg.sv
ita_tb_prs.sv
