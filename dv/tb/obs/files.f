+incdir+.
ita_tb_obs_if.sv
ita_tb_obs_pkg.sv
ita_tb_obs.sv
