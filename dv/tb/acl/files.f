+incdir+.
ita_tb_acl_if.sv
ita_tb_acl_pkg.sv
ita_tb_acl.sv
