# Proof of the deliberate test bug m01 (ita_rsv_tables: a table's second bound on the
# table-access index, idx < size, made idx <= size): no access is granted with an index at or
# above its table's size, so the two comparisons agree wherever they are used and the mutated
# copy is equivalent (ita_mut_m01_inv.sv states the argument); k-induction (smtbmc, depth 4),
# Lab-min and the Edge-switch. The RTL's own concurrent assertions are not read
# (--ignore-assertions).
[tasks]
lab
edge

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
lab: read_slang --ignore-assertions ita_cfg_pkg.sv ita_pkg.sv ita_common_pkg.sv ita_rsv_pkg.sv ita_ram_1r1w.sv ita_ta_front.sv gold.sv ita_mut_m01_inv.sv --top ita_mut_m01_inv -G EDGE=0
edge: read_slang --ignore-assertions ita_cfg_pkg.sv ita_pkg.sv ita_common_pkg.sv ita_rsv_pkg.sv ita_ram_1r1w.sv ita_ta_front.sv gold.sv ita_mut_m01_inv.sv --top ita_mut_m01_inv -G EDGE=1
prep -top ita_mut_m01_inv
add -assert o_ok ita_mut_m01_inv
opt_clean

[files]
ita_cfg_pkg.sv gold/rtl/pkg/ita_cfg_pkg.sv
ita_pkg.sv gold/rtl/pkg/ita_pkg.sv
ita_common_pkg.sv gold/rtl/common/ita_common_pkg.sv
ita_rsv_pkg.sv gold/rtl/rsv/ita_rsv_pkg.sv
ita_ram_1r1w.sv gold/rtl/common/ita_ram_1r1w.sv
ita_ta_front.sv gold/rtl/common/ita_ta_front.sv
gold.sv gold/rtl/rsv/ita_rsv_tables.sv
ita_mut_m01_inv.sv
