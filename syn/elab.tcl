# Structural check of the whole design (make elab): Yosys reads it through read_slang,
# elaborates one shipped configuration and fails on a latch, a combinational loop, an
# undriven net or a net with more than one driver.
# Arguments: <file list> <top module>
yosys -import
set flist [lindex $argv 0]
set top [lindex $argv 1]
# Concurrent assertions are for simulation; read_slang takes only simple clocked ones.
read_slang --ignore-assertions -F $flist --top $top
hierarchy -check -top $top
proc
# proc turns an incompletely assigned combinational signal into a latch cell.
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
flatten
opt_clean
# check finds undriven and multiply driven nets and combinational loops; -assert turns each
# of its warnings into an error.
check -assert
stat -top $top
