# Ternary ACL testbench: ita_acl alone, the bench presenting lookups (one per cycle) and playing
# the table-access master, every result, hit event and table response checked against a model
# written from the specification chapter "Ternary ACL".
TB_NAMES += acl
acl_TOP := ita_tb_acl
acl_FILES := -F rtl/pkg/pkg.f -F rtl/common/common.f -F rtl/acl/acl.f -F dv/tb/acl/files.f
acl_CFGS := edge lab
acl_RUNS := random update ipv6 reset
acl_ARGS_random := +test=random +seed=31
acl_ARGS_update := +test=update +seed=33
acl_ARGS_ipv6 := +test=ipv6 +seed=35
acl_ARGS_reset := +test=reset +seed=37
acl_ARGS_random_lab := +rounds=300 +lookups=8000 +max_cycles=5000000
acl_ARGS_update_lab := +commits=100000 +max_cycles=5000000
acl_ARGS_ipv6_lab := +rounds=300 +lookups=8000 +max_cycles=5000000
acl_ARGS_reset_lab := +rounds=600 +lookups=4000 +max_cycles=5000000
acl_ARGS_random_edge := +rounds=50 +lookups=12000 +max_cycles=2000000
acl_ARGS_update_edge := +commits=20000 +max_cycles=2000000
acl_ARGS_ipv6_edge := +rounds=50 +lookups=12000 +max_cycles=2000000
acl_ARGS_reset_edge := +rounds=60 +lookups=8000 +max_cycles=2000000
acl_VFLAGS := -Wno-fatal
