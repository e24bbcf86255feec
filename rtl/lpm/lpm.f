ita_lpm_pkg.sv
ita_lpm_level.sv
ita_lpm_ta.sv
ita_lpm.sv
