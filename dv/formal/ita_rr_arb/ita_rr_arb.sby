# Proof of the round-robin arbiter ita_rr_arb (properties in ita_rr_arb_fv.sv), for a power
# of two and two other requester counts. Run by dv/formal/run_formal.sh.
[tasks]
n2 n
n4 n
n5 n n5g
n5_cover cov n5g

[options]
n: mode prove
cov: mode cover
cov: depth 12

[engines]
n: abc pdr
cov: smtbmc yices

[script]
n2: read_slang -D FORMAL ita_rr_arb_fv.sv ita_rr_arb_bb.sv --top ita_rr_arb_fv -G N=2
n4: read_slang -D FORMAL ita_rr_arb_fv.sv ita_rr_arb_bb.sv --top ita_rr_arb_fv -G N=4
n5g: read_slang -D FORMAL ita_rr_arb_fv.sv ita_rr_arb_bb.sv --top ita_rr_arb_fv -G N=5
delete =ita_rr_arb
n2: read_slang --ignore-assertions ita_rr_arb.sv --top ita_rr_arb -G N=2
n4: read_slang --ignore-assertions ita_rr_arb.sv --top ita_rr_arb -G N=4
n5g: read_slang --ignore-assertions ita_rr_arb.sv --top ita_rr_arb -G N=5
setparam -unset N -unset IW ita_rr_arb_fv/u_dut
hierarchy -check -top ita_rr_arb_fv
prep -top ita_rr_arb_fv

[files]
ita_rr_arb_fv.sv
ita_rr_arb_bb.sv
../../../rtl/common/ita_rr_arb.sv
