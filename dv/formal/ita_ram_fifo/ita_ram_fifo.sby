# Proof of the RAM FIFO ita_ram_fifo (properties in ita_ram_fifo_fv.sv) for a depth of 4,
# without and with the fill sweep of a free list, with the head in flops and in the RAM's
# read register (the egress FIFO's variant); a depth of 8 was left out (abc pdr stopped
# undecided after 16 minutes). Reachability of a full FIFO and of a
# marked entry popped. Run by dv/formal/run_formal.sh.
[tasks]
d4 prv
d4_fill prv
d4_head prv
d4_fill_cover cov

[options]
prv: mode prove
cov: mode cover
cov: depth 24

[engines]
prv: abc pdr
cov: smtbmc yices

[script]
d4: read_slang -D FORMAL ita_ram_fifo_fv.sv ita_ram_fifo_bb.sv --top ita_ram_fifo_fv -G W=3 -G D=4 -G FILL=0
d4_fill: read_slang -D FORMAL ita_ram_fifo_fv.sv ita_ram_fifo_bb.sv --top ita_ram_fifo_fv -G W=3 -G D=4 -G FILL=1
d4_head: read_slang -D FORMAL ita_ram_fifo_fv.sv ita_ram_fifo_bb.sv --top ita_ram_fifo_fv -G W=3 -G D=4 -G FILL=0 -G HEAD_RAM=1
d4_fill_cover: read_slang -D FORMAL ita_ram_fifo_fv.sv ita_ram_fifo_bb.sv --top ita_ram_fifo_fv -G W=3 -G D=4 -G FILL=1
delete =ita_ram_fifo
d4: read_slang --ignore-assertions ita_common_pkg.sv ita_ram_1r1w.sv ita_ram_fifo.sv --top ita_ram_fifo -G W=3 -G D=4 -G FILL=0
d4_fill: read_slang --ignore-assertions ita_common_pkg.sv ita_ram_1r1w.sv ita_ram_fifo.sv --top ita_ram_fifo -G W=3 -G D=4 -G FILL=1
d4_head: read_slang --ignore-assertions ita_common_pkg.sv ita_ram_1r1w.sv ita_ram_fifo.sv --top ita_ram_fifo -G W=3 -G D=4 -G FILL=0 -G HEAD_RAM=1
d4_fill_cover: read_slang --ignore-assertions ita_common_pkg.sv ita_ram_1r1w.sv ita_ram_fifo.sv --top ita_ram_fifo -G W=3 -G D=4 -G FILL=1
setparam -unset W -unset D -unset FILL -unset HEAD_RAM -unset AW ita_ram_fifo_fv/u_dut
hierarchy -check -top ita_ram_fifo_fv
prep -top ita_ram_fifo_fv

[files]
ita_ram_fifo_fv.sv
ita_ram_fifo_bb.sv
../../../rtl/common/ita_common_pkg.sv
../../../rtl/common/ita_ram_1r1w.sv
../../../rtl/common/ita_ram_fifo.sv
