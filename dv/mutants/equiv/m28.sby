# Equivalence proof of the deliberate test bug m28 (walk_r reset to 1 in ita_obs_snap_copy):
# gold.sv is the RTL as written, gate.sv the mutated copy with its module renamed
# (dv/mutants/equiv.sh prepares both), compared by ita_mut_m28_miter.sv from the first reset
# on; unbounded (abc pdr), for a power-of-two depth and another one. The RTL's own concurrent
# assertions are not read (--ignore-assertions): the proof compares outputs only.
[tasks]
d16
d12

[options]
mode prove

[engines]
abc pdr

[script]
d16: read_slang --ignore-assertions ita_cfg_pkg.sv ita_pkg.sv ita_obs_pkg.sv gold.sv gate.sv --top ita_obs_snap_copy --top ita_obs_snap_copy_gate -G DEPTH=16
d12: read_slang --ignore-assertions ita_cfg_pkg.sv ita_pkg.sv ita_obs_pkg.sv gold.sv gate.sv --top ita_obs_snap_copy --top ita_obs_snap_copy_gate -G DEPTH=12
read_verilog -formal -sv ita_mut_m28_miter.sv
d16: chparam -set DEPTH 16 ita_mut_m28_miter
d12: chparam -set DEPTH 12 ita_mut_m28_miter
prep -top ita_mut_m28_miter

[files]
ita_cfg_pkg.sv gold/rtl/pkg/ita_cfg_pkg.sv
ita_pkg.sv gold/rtl/pkg/ita_pkg.sv
ita_obs_pkg.sv gold/rtl/obs/ita_obs_pkg.sv
gold.sv gold/rtl/obs/ita_obs_snap_copy.sv
gate.sv
ita_mut_m28_miter.sv
