# Proof of the table-access front end ita_ta_front (properties in ita_ta_front_fv.sv) for
# each claim mode (pulse as the prefix engine and the resolver use it, level as the buffer
# manager, the replicator and the dispatcher, none with direct answers as the aggregator),
# two wait times, and reachability of a claim and of a read answered with data.
# Run by dv/formal/run_formal.sh.
[tasks]
pulse_w4 prv
pulse_w5 prv
level_w4 prv
level_w16_direct prv
none_direct prv
pulse_w4_cover cov

[options]
prv: mode prove
cov: mode cover
cov: depth 20

[engines]
prv: abc pdr
cov: smtbmc yices

[script]
pulse_w4: read_slang -D FORMAL ita_ta_front_fv.sv ita_ta_front_bb.sv --top ita_ta_front_fv -G CLAIM=1 -G WAIT=4 -G DIRECT=0
pulse_w5: read_slang -D FORMAL ita_ta_front_fv.sv ita_ta_front_bb.sv --top ita_ta_front_fv -G CLAIM=1 -G WAIT=5 -G DIRECT=0
level_w4: read_slang -D FORMAL ita_ta_front_fv.sv ita_ta_front_bb.sv --top ita_ta_front_fv -G CLAIM=2 -G WAIT=4 -G DIRECT=0
level_w16_direct: read_slang -D FORMAL ita_ta_front_fv.sv ita_ta_front_bb.sv --top ita_ta_front_fv -G CLAIM=2 -G WAIT=16 -G DIRECT=1
none_direct: read_slang -D FORMAL ita_ta_front_fv.sv ita_ta_front_bb.sv --top ita_ta_front_fv -G CLAIM=0 -G WAIT=4 -G DIRECT=1
pulse_w4_cover: read_slang -D FORMAL ita_ta_front_fv.sv ita_ta_front_bb.sv --top ita_ta_front_fv -G CLAIM=1 -G WAIT=4 -G DIRECT=0
delete =ita_ta_front
pulse_w4: read_slang --ignore-assertions ita_common_pkg.sv ita_ta_front.sv --top ita_ta_front -G TGW=2 -G FW=2 -G SW=2 -G RW=2 -G CLAIM=1 -G WAIT=4 -G DIRECT=0
pulse_w5: read_slang --ignore-assertions ita_common_pkg.sv ita_ta_front.sv --top ita_ta_front -G TGW=2 -G FW=2 -G SW=2 -G RW=2 -G CLAIM=1 -G WAIT=5 -G DIRECT=0
level_w4: read_slang --ignore-assertions ita_common_pkg.sv ita_ta_front.sv --top ita_ta_front -G TGW=2 -G FW=2 -G SW=2 -G RW=2 -G CLAIM=2 -G WAIT=4 -G DIRECT=0
level_w16_direct: read_slang --ignore-assertions ita_common_pkg.sv ita_ta_front.sv --top ita_ta_front -G TGW=2 -G FW=2 -G SW=2 -G RW=2 -G CLAIM=2 -G WAIT=16 -G DIRECT=1
none_direct: read_slang --ignore-assertions ita_common_pkg.sv ita_ta_front.sv --top ita_ta_front -G TGW=2 -G FW=2 -G SW=2 -G RW=2 -G CLAIM=0 -G WAIT=4 -G DIRECT=1
pulse_w4_cover: read_slang --ignore-assertions ita_common_pkg.sv ita_ta_front.sv --top ita_ta_front -G TGW=2 -G FW=2 -G SW=2 -G RW=2 -G CLAIM=1 -G WAIT=4 -G DIRECT=0
setparam -unset TGW -unset FW -unset SW -unset RW -unset CLAIM -unset WAIT -unset DIRECT -unset CW ita_ta_front_fv/u_dut
hierarchy -check -top ita_ta_front_fv
prep -top ita_ta_front_fv

[files]
ita_ta_front_fv.sv
ita_ta_front_bb.sv
../../../rtl/common/ita_common_pkg.sv
../../../rtl/common/ita_ta_front.sv
