# Structural check of the whole design (make elab): Yosys reads it through read_slang,
# elaborates one shipped configuration and fails on a latch, a combinational loop, an
# undriven net or a net with more than one driver.
# Arguments: <file list> <top module> <log file>
set flist [lindex $argv 0]
set top [lindex $argv 1]
# Concurrent assertions are for simulation; read_slang takes only simple clocked ones.
yosys read_slang --ignore-assertions -F $flist --top $top
yosys hierarchy -check -top $top
# read_slang drives a variable that nothing assigns with a buffer of constant X; list them.
set bufs_file [file join [file dirname [lindex $argv 2]] "$top.undriven.txt"]
yosys tee -q -o $bufs_file dump {t:$buf}
set fh [open $bufs_file r]
set undriven 0
set cell ""
while {[gets $fh line] >= 0} {
  if {[regexp {^\s*cell \$buf (\S+)} $line -> name]} {
    set cell $name
  } elseif {[regexp {^\s*connect \\A [0-9]+'x+$} $line]} {
    puts "elab: undriven variable (constant X buffer $cell)"
    incr undriven
  }
}
close $fh
if {$undriven > 0} {
  error "elab: $undriven undriven variables in $top"
}
yosys proc
# proc turns an incompletely assigned combinational signal into a latch cell.
yosys select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr}
yosys flatten
yosys opt_clean
# check finds undriven and multiply driven nets and combinational loops; -assert turns each
# of its warnings into an error.
yosys check -assert
yosys stat -top $top
