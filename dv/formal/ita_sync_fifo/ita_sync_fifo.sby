# Proof of the synchronous FIFO ita_sync_fifo (properties in ita_sync_fifo_fv.sv) for depths
# 2, 4 and 8 with 4-bit data, and reachability of a full FIFO and of a tracked pair leaving.
# Run by dv/formal/run_formal.sh.
[tasks]
d2 prv
d4 prv
d8 prv
d4_cover cov

[options]
prv: mode prove
cov: mode cover
cov: depth 16

[engines]
prv: abc pdr
cov: smtbmc yices

[script]
d2: read_slang -D FORMAL ita_sync_fifo_fv.sv ita_sync_fifo_bb.sv --top ita_sync_fifo_fv -G D=2 -G W=4
d4: read_slang -D FORMAL ita_sync_fifo_fv.sv ita_sync_fifo_bb.sv --top ita_sync_fifo_fv -G D=4 -G W=4
d4_cover: read_slang -D FORMAL ita_sync_fifo_fv.sv ita_sync_fifo_bb.sv --top ita_sync_fifo_fv -G D=4 -G W=4
d8: read_slang -D FORMAL ita_sync_fifo_fv.sv ita_sync_fifo_bb.sv --top ita_sync_fifo_fv -G D=8 -G W=4
delete =ita_sync_fifo
d2: read_slang --ignore-assertions ita_sync_fifo.sv --top ita_sync_fifo -G D=2 -G W=4
d4: read_slang --ignore-assertions ita_sync_fifo.sv --top ita_sync_fifo -G D=4 -G W=4
d4_cover: read_slang --ignore-assertions ita_sync_fifo.sv --top ita_sync_fifo -G D=4 -G W=4
d8: read_slang --ignore-assertions ita_sync_fifo.sv --top ita_sync_fifo -G D=8 -G W=4
setparam -unset W -unset D -unset AW ita_sync_fifo_fv/u_dut
hierarchy -check -top ita_sync_fifo_fv
prep -top ita_sync_fifo_fv

[files]
ita_sync_fifo_fv.sv
ita_sync_fifo_bb.sv
../../../rtl/common/ita_sync_fifo.sv
