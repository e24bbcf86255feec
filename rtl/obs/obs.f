ita_obs_pkg.sv
ita_obs_snap_copy.sv
ita_obs_cnt_bank.sv
ita_obs_hist.sv
ita_obs_wm.sv
ita_obs_trace.sv
ita_obs_cap_match.sv
ita_obs_cap_store.sv
ita_obs_cap.sv
ita_obs.sv
