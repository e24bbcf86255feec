# Proof of the credit counter ita_credit_cnt (properties and input contract in
# ita_credit_cnt_fv.sv) for MAX = 1, 5, 8 and 32 (the descriptor credits of the parser).
# Run by dv/formal/run_formal.sh.
[tasks]
m1
m5 max5
m8
m32
m5_cover max5

[options]
~m5_cover: mode prove
m5_cover: mode cover
m5_cover: depth 12

[engines]
~m5_cover: abc pdr
m5_cover: smtbmc yices

[script]
m1: read_slang -D FORMAL ita_credit_cnt_fv.sv ita_credit_cnt_bb.sv --top ita_credit_cnt_fv -G MAX=1
max5: read_slang -D FORMAL ita_credit_cnt_fv.sv ita_credit_cnt_bb.sv --top ita_credit_cnt_fv -G MAX=5
m8: read_slang -D FORMAL ita_credit_cnt_fv.sv ita_credit_cnt_bb.sv --top ita_credit_cnt_fv -G MAX=8
m32: read_slang -D FORMAL ita_credit_cnt_fv.sv ita_credit_cnt_bb.sv --top ita_credit_cnt_fv -G MAX=32
delete =ita_credit_cnt
m1: read_slang --ignore-assertions ita_credit_cnt.sv --top ita_credit_cnt -G MAX=1
max5: read_slang --ignore-assertions ita_credit_cnt.sv --top ita_credit_cnt -G MAX=5
m8: read_slang --ignore-assertions ita_credit_cnt.sv --top ita_credit_cnt -G MAX=8
m32: read_slang --ignore-assertions ita_credit_cnt.sv --top ita_credit_cnt -G MAX=32
setparam -unset MAX -unset CW ita_credit_cnt_fv/u_dut
hierarchy -check -top ita_credit_cnt_fv
prep -top ita_credit_cnt_fv

[files]
ita_credit_cnt_fv.sv
ita_credit_cnt_bb.sv
../../../rtl/common/ita_credit_cnt.sv
