ita_acl_pkg.sv
ita_acl_match.sv
ita_acl_clk_gate.sv
ita_acl_prio.sv
ita_acl_ta.sv
ita_acl.sv
