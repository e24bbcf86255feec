ita_cfg_pkg.sv
ita_pkg.sv
