ita_obs_pkg.sv
ita_obs_cnt_bank.sv
ita_obs.sv
