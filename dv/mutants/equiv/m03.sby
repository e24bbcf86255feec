# Proof of the deliberate test bug m03 (ita_obs_cnt_bank: the reset branch of the last-write
# valid removed): in the RTL as written, while that valid is low after a reset, every
# operation in S1 that does not add to zero has an operation on its entry one or two stages
# ahead, so the S1 base that the valid selects is not used there and the mutated copy is
# equivalent (ita_mut_m03_inv.sv states the argument and the invariants that make it
# inductive); k-induction (smtbmc, depth 4), one task for each distinct bank of Lab-min and
# the Edge-switch (the other banks share a task's parameters). The RTL's own concurrent
# assertions are not read (--ignore-assertions).
[tasks]
lab_rx
lab_enq
lab_drop_ing
lab_drop_core
lab_em
lab_hist
edge_rx
edge_enq
edge_drop_ing
edge_drop_core
edge_em
edge_hist

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
lab_rx: read_slang --ignore-assertions ita_cfg_pkg.sv ita_pkg.sv ita_common_pkg.sv ita_obs_pkg.sv ita_ram_1r1w.sv ita_obs_snap_copy.sv gold.sv ita_mut_m03_inv.sv --top ita_mut_m03_inv -G EDGE=0 -G BANK=0
lab_enq: read_slang --ignore-assertions ita_cfg_pkg.sv ita_pkg.sv ita_common_pkg.sv ita_obs_pkg.sv ita_ram_1r1w.sv ita_obs_snap_copy.sv gold.sv ita_mut_m03_inv.sv --top ita_mut_m03_inv -G EDGE=0 -G BANK=2
lab_drop_ing: read_slang --ignore-assertions ita_cfg_pkg.sv ita_pkg.sv ita_common_pkg.sv ita_obs_pkg.sv ita_ram_1r1w.sv ita_obs_snap_copy.sv gold.sv ita_mut_m03_inv.sv --top ita_mut_m03_inv -G EDGE=0 -G BANK=5
lab_drop_core: read_slang --ignore-assertions ita_cfg_pkg.sv ita_pkg.sv ita_common_pkg.sv ita_obs_pkg.sv ita_ram_1r1w.sv ita_obs_snap_copy.sv gold.sv ita_mut_m03_inv.sv --top ita_mut_m03_inv -G EDGE=0 -G BANK=6
lab_em: read_slang --ignore-assertions ita_cfg_pkg.sv ita_pkg.sv ita_common_pkg.sv ita_obs_pkg.sv ita_ram_1r1w.sv ita_obs_snap_copy.sv gold.sv ita_mut_m03_inv.sv --top ita_mut_m03_inv -G EDGE=0 -G BANK=10
lab_hist: read_slang --ignore-assertions ita_cfg_pkg.sv ita_pkg.sv ita_common_pkg.sv ita_obs_pkg.sv ita_ram_1r1w.sv ita_obs_snap_copy.sv gold.sv ita_mut_m03_inv.sv --top ita_mut_m03_inv -G EDGE=0 -G BANK=11
edge_rx: read_slang --ignore-assertions ita_cfg_pkg.sv ita_pkg.sv ita_common_pkg.sv ita_obs_pkg.sv ita_ram_1r1w.sv ita_obs_snap_copy.sv gold.sv ita_mut_m03_inv.sv --top ita_mut_m03_inv -G EDGE=1 -G BANK=0
edge_enq: read_slang --ignore-assertions ita_cfg_pkg.sv ita_pkg.sv ita_common_pkg.sv ita_obs_pkg.sv ita_ram_1r1w.sv ita_obs_snap_copy.sv gold.sv ita_mut_m03_inv.sv --top ita_mut_m03_inv -G EDGE=1 -G BANK=2
edge_drop_ing: read_slang --ignore-assertions ita_cfg_pkg.sv ita_pkg.sv ita_common_pkg.sv ita_obs_pkg.sv ita_ram_1r1w.sv ita_obs_snap_copy.sv gold.sv ita_mut_m03_inv.sv --top ita_mut_m03_inv -G EDGE=1 -G BANK=5
edge_drop_core: read_slang --ignore-assertions ita_cfg_pkg.sv ita_pkg.sv ita_common_pkg.sv ita_obs_pkg.sv ita_ram_1r1w.sv ita_obs_snap_copy.sv gold.sv ita_mut_m03_inv.sv --top ita_mut_m03_inv -G EDGE=1 -G BANK=6
edge_em: read_slang --ignore-assertions ita_cfg_pkg.sv ita_pkg.sv ita_common_pkg.sv ita_obs_pkg.sv ita_ram_1r1w.sv ita_obs_snap_copy.sv gold.sv ita_mut_m03_inv.sv --top ita_mut_m03_inv -G EDGE=1 -G BANK=10
edge_hist: read_slang --ignore-assertions ita_cfg_pkg.sv ita_pkg.sv ita_common_pkg.sv ita_obs_pkg.sv ita_ram_1r1w.sv ita_obs_snap_copy.sv gold.sv ita_mut_m03_inv.sv --top ita_mut_m03_inv -G EDGE=1 -G BANK=11
prep -top ita_mut_m03_inv
add -assert o_ok ita_mut_m03_inv
opt_clean

[files]
ita_cfg_pkg.sv gold/rtl/pkg/ita_cfg_pkg.sv
ita_pkg.sv gold/rtl/pkg/ita_pkg.sv
ita_common_pkg.sv gold/rtl/common/ita_common_pkg.sv
ita_obs_pkg.sv gold/rtl/obs/ita_obs_pkg.sv
ita_ram_1r1w.sv gold/rtl/common/ita_ram_1r1w.sv
ita_obs_snap_copy.sv gold/rtl/obs/ita_obs_snap_copy.sv
gold.sv gold/rtl/obs/ita_obs_cnt_bank.sv
ita_mut_m03_inv.sv
