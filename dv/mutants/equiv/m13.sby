# Equivalence proof of the deliberate test bug m13 (ita_prs_in: the open packet's word offset
# advanced without the tail packet in the word): gold.sv is the RTL as written, gate.sv the
# mutated copy with its module renamed (dv/mutants/equiv.sh prepares both), compared by
# ita_mut_m13_miter.sv under the parser's input rule from a reset on, unbounded (abc pdr),
# Lab-min and the Edge-switch. The RTL's own concurrent assertions are not read
# (--ignore-assertions): the proof compares outputs only.
[tasks]
lab
edge

[options]
mode prove

[engines]
abc pdr

[script]
lab: read_slang --ignore-assertions ita_cfg_pkg.sv ita_pkg.sv ita_prs_pkg.sv gold.sv gate.sv ita_mut_m13_miter.sv --top ita_mut_m13_miter -G EDGE=0
edge: read_slang --ignore-assertions ita_cfg_pkg.sv ita_pkg.sv ita_prs_pkg.sv gold.sv gate.sv ita_mut_m13_miter.sv --top ita_mut_m13_miter -G EDGE=1
prep -top ita_mut_m13_miter
add -assert o_ok ita_mut_m13_miter
opt_clean

[files]
ita_cfg_pkg.sv gold/rtl/pkg/ita_cfg_pkg.sv
ita_pkg.sv gold/rtl/pkg/ita_pkg.sv
ita_prs_pkg.sv gold/rtl/prs/ita_prs_pkg.sv
gold.sv gold/rtl/prs/ita_prs_in.sv
gate.sv
ita_mut_m13_miter.sv
