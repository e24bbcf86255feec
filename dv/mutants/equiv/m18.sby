# Proof of the deliberate test bug m18 (ita_ped_rdctx: the next-cell valid kept, not cleared,
# at a frame's final read): the RTL as written (gold.sv) holds the next-cell valid low in
# every cycle that takes the mutated statement's branch, so the mutated copy assigns the same
# value there and is equivalent (ita_mut_m18_inv.sv states the argument, the input rules and
# the invariants that make it inductive); k-induction (smtbmc, depth 8), Lab-min (four core
# words per cell) and the Edge-switch (one). The RTL's own concurrent assertions are not read
# (--ignore-assertions).
[tasks]
lab
edge

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
lab: read_slang --ignore-assertions ita_cfg_pkg.sv ita_pkg.sv ita_common_pkg.sv ita_ped_pkg.sv ita_sync_fifo.sv gold.sv ita_mut_m18_inv.sv --top ita_mut_m18_inv -G EDGE=0
edge: read_slang --ignore-assertions ita_cfg_pkg.sv ita_pkg.sv ita_common_pkg.sv ita_ped_pkg.sv ita_sync_fifo.sv gold.sv ita_mut_m18_inv.sv --top ita_mut_m18_inv -G EDGE=1
prep -top ita_mut_m18_inv
add -assert o_ok ita_mut_m18_inv
opt_clean

[files]
ita_cfg_pkg.sv gold/rtl/pkg/ita_cfg_pkg.sv
ita_pkg.sv gold/rtl/pkg/ita_pkg.sv
ita_common_pkg.sv gold/rtl/common/ita_common_pkg.sv
ita_ped_pkg.sv gold/rtl/ped/ita_ped_pkg.sv
ita_sync_fifo.sv gold/rtl/common/ita_sync_fifo.sv
gold.sv gold/rtl/ped/ita_ped_rdctx.sv
ita_mut_m18_inv.sv
