ita_rsv_pkg.sv
ita_rsv_tables.sv
ita_rsv_resolve.sv
ita_rsv.sv
