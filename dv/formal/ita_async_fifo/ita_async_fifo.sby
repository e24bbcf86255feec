# Proof of the dual-clock FIFO ita_async_fifo (properties in ita_async_fifo_fv.sv) in
# multiclock mode: both clocks are free inputs, so every order and ratio of their edges is
# covered. Proved (abc pdr): every property with ordering (p_data) for two entries of one
# bit, with and without packet commit and rewind; occupancy, full and empty (p_occ, p_valid,
# p_wfree, p_rlevel) for four entries of two bits, with and without commit and rewind. For
# four entries ordering is checked by a bounded model check of 28 steps only (smtbmc), no
# proof: abc pdr did not decide it within 15 minutes. Reachability of a full FIFO and of a
# marked entry read out. Run by dv/formal/run_formal.sh.
[tasks]
aw1_pkt0 prv aw1p0
aw1_pkt1 prv aw1p1
aw2_pkt0 prv aw2p0
aw2_pkt1 prv aw2p1
aw2_pkt1_order_bmc bmc aw2p1o
aw2_pkt1_cover cov aw2p1o

[options]
multiclock on
prv: mode prove
bmc: mode bmc
bmc: depth 28
cov: mode cover
cov: depth 30

[engines]
prv: abc pdr
bmc: smtbmc yices
cov: smtbmc yices

[script]
aw1p0: read_slang -D FORMAL ita_async_fifo_fv.sv ita_async_fifo_bb.sv --top ita_async_fifo_fv -G W=1 -G AW=1 -G PKT=0 -G ORDER=1
aw1p1: read_slang -D FORMAL ita_async_fifo_fv.sv ita_async_fifo_bb.sv --top ita_async_fifo_fv -G W=1 -G AW=1 -G PKT=1 -G ORDER=1
aw2p0: read_slang -D FORMAL ita_async_fifo_fv.sv ita_async_fifo_bb.sv --top ita_async_fifo_fv -G W=2 -G AW=2 -G PKT=0 -G ORDER=0
aw2p1: read_slang -D FORMAL ita_async_fifo_fv.sv ita_async_fifo_bb.sv --top ita_async_fifo_fv -G W=2 -G AW=2 -G PKT=1 -G ORDER=0
aw2p1o: read_slang -D FORMAL ita_async_fifo_fv.sv ita_async_fifo_bb.sv --top ita_async_fifo_fv -G W=2 -G AW=2 -G PKT=1 -G ORDER=1
delete =ita_async_fifo
aw1p0: read_slang --ignore-assertions ita_common_pkg.sv ita_reset_sync.sv ita_sync_2ff.sv ita_ram_2c.sv ita_async_fifo.sv --top ita_async_fifo -G W=1 -G AW=1 -G PKT=0
aw1p1: read_slang --ignore-assertions ita_common_pkg.sv ita_reset_sync.sv ita_sync_2ff.sv ita_ram_2c.sv ita_async_fifo.sv --top ita_async_fifo -G W=1 -G AW=1 -G PKT=1
aw2p0: read_slang --ignore-assertions ita_common_pkg.sv ita_reset_sync.sv ita_sync_2ff.sv ita_ram_2c.sv ita_async_fifo.sv --top ita_async_fifo -G W=2 -G AW=2 -G PKT=0
aw2p1: read_slang --ignore-assertions ita_common_pkg.sv ita_reset_sync.sv ita_sync_2ff.sv ita_ram_2c.sv ita_async_fifo.sv --top ita_async_fifo -G W=2 -G AW=2 -G PKT=1
aw2p1o: read_slang --ignore-assertions ita_common_pkg.sv ita_reset_sync.sv ita_sync_2ff.sv ita_ram_2c.sv ita_async_fifo.sv --top ita_async_fifo -G W=2 -G AW=2 -G PKT=1
setparam -unset W -unset AW -unset PKT ita_async_fifo_fv/u_dut
hierarchy -check -top ita_async_fifo_fv
prep -top ita_async_fifo_fv

[files]
ita_async_fifo_fv.sv
ita_async_fifo_bb.sv
../../../rtl/common/ita_common_pkg.sv
../../../rtl/common/ita_reset_sync.sv
../../../rtl/common/ita_sync_2ff.sv
../../../rtl/common/ita_ram_2c.sv
../../../rtl/common/ita_async_fifo.sv
