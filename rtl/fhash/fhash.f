ita_fhash_pkg.sv
ita_fhash_ta.sv
ita_fhash.sv
