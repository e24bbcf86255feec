# Proof of the skid buffer ita_skid_buf (properties in ita_skid_buf_fv.sv) with 4-bit and
# 1-bit data, and reachability of a full buffer, of an item in and out in one cycle and of a
# tracked pair leaving.
# Run by dv/formal/run_formal.sh.
[tasks]
w4 prv
w1 prv
w4_cover cov

[options]
prv: mode prove
cov: mode cover
cov: depth 12

[engines]
prv: abc pdr
cov: smtbmc yices

[script]
w4: read_slang -D FORMAL ita_skid_buf_fv.sv ita_skid_buf_bb.sv --top ita_skid_buf_fv -G W=4
w4_cover: read_slang -D FORMAL ita_skid_buf_fv.sv ita_skid_buf_bb.sv --top ita_skid_buf_fv -G W=4
w1: read_slang -D FORMAL ita_skid_buf_fv.sv ita_skid_buf_bb.sv --top ita_skid_buf_fv -G W=1
delete =ita_skid_buf
w4: read_slang --ignore-assertions ita_skid_buf.sv --top ita_skid_buf -G W=4
w4_cover: read_slang --ignore-assertions ita_skid_buf.sv --top ita_skid_buf -G W=4
w1: read_slang --ignore-assertions ita_skid_buf.sv --top ita_skid_buf -G W=1
setparam -unset W ita_skid_buf_fv/u_dut
hierarchy -check -top ita_skid_buf_fv
prep -top ita_skid_buf_fv

[files]
ita_skid_buf_fv.sv
ita_skid_buf_bb.sv
../../../rtl/common/ita_skid_buf.sv
