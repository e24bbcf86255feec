ita_mcr_pkg.sv
ita_mcr_expand.sv
ita_mcr.sv
