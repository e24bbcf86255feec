# Timing constraints of one Itasca-ESW unit alone, Edge-switch configuration, for the ASAP7
# flow (make synth-unit UNIT=<unit>); time unit ps. The same conventions as the whole-design
# constraints: core clock 625 MHz, MAC port clocks 390.625 MHz, control clock 200 MHz, the
# domains asynchronous to each other (every crossing is a common cell), so the clock groups
# are exclusive.
#
# Port delays: every data port of the unit, that is every input other than a clock (resets
# included, as in the whole-design constraints) and every output, has an input or output
# delay of 20 percent of the period of its domain's clock, against that clock. A path from
# an input through logic to an output of the unit has 60 percent of the period.
#
# The flow takes the clock period for the synthesis delay target from a line
# "set clk_period <value>"; the core clock period is written so.
set clk_period 1600
set port_period 2560
set ctrl_period 5000
set io_pct 0.2

# Clocks: the core clock port is i_clk (most units) or i_core_clk (ING).
set core_clk_port [get_ports -quiet {i_clk i_core_clk}]
if {[llength $core_clk_port] != 1} {
  error "ita_unit.sdc: expected one core clock port, i_clk or i_core_clk"
}
create_clock -name core_clk -period $clk_period $core_clk_port
set groups [list [get_clocks core_clk]]
if {[llength [get_ports -quiet i_ctrl_clk]] > 0} {
  create_clock -name ctrl_clk -period $ctrl_period [get_ports i_ctrl_clk]
  lappend groups [get_clocks ctrl_clk]
}
foreach dir {rx tx} {
  foreach port [get_ports -quiet "i_${dir}_clk*"] {
    set name [get_full_name $port]
    regexp {\[([0-9]+)\]$} $name -> p
    create_clock -name ${dir}_clk_$p -period $port_period $port
    lappend groups [get_clocks ${dir}_clk_$p]
  }
}
if {[llength $groups] > 1} {
  set group_args {}
  foreach g $groups {
    lappend group_args -group $g
  }
  set_clock_groups -asynchronous {*}$group_args
}

# The domain of a data port, from its name and bit index: MAC stream bits belong to the
# rx_clk or tx_clk of their port (64 data bits and 8 keep bits per port); the CPU inject and
# trap streams and the control reset to ctrl_clk; every other port to core_clk (the transmit
# and receive enables and maximum lengths are control registers of the core clock).
proc ita_port_clock {name} {
  set base $name
  set idx 0
  regexp {^([A-Za-z0-9_]+)\[([0-9]+)\]$} $name -> base idx
  switch -regexp -- $base {
    {^i_rx_(rst_n|tvalid|tlast|tuser)$} { return rx_clk_$idx }
    {^i_rx_tdata$} { return rx_clk_[expr {$idx / 64}] }
    {^i_rx_tkeep$} { return rx_clk_[expr {$idx / 8}] }
    {^(i_tx_(rst_n|tready|pause)|o_tx_(tvalid|tlast|tuser))$} { return tx_clk_$idx }
    {^o_tx_tdata$} { return tx_clk_[expr {$idx / 64}] }
    {^o_tx_tkeep$} { return tx_clk_[expr {$idx / 8}] }
    {^(i_ctrl_rst_n|i_inj_.*|o_inj_.*|i_trap_.*|o_trap_.*)$} { return ctrl_clk }
    default { return core_clk }
  }
}

proc ita_period {clk} {
  global clk_period port_period ctrl_period
  switch -glob -- $clk {
    core_clk { return $clk_period }
    ctrl_clk { return $ctrl_period }
    default { return $port_period }
  }
}

set in_ports [dict create]
foreach port [all_inputs -no_clocks] {
  dict lappend in_ports [ita_port_clock [get_full_name $port]] $port
}
dict for {clk ports} $in_ports {
  set_input_delay [expr {[ita_period $clk] * $io_pct}] -clock $clk $ports
}
set out_ports [dict create]
foreach port [all_outputs] {
  dict lappend out_ports [ita_port_clock [get_full_name $port]] $port
}
dict for {clk ports} $out_ports {
  set_output_delay [expr {[ita_period $clk] * $io_pct}] -clock $clk $ports
}
