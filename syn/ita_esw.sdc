# Timing constraints of Itasca-ESW for the ASAP7 flow (time unit: ps).
# Clocks of the specification: core 625 MHz, MAC ports 390.625 MHz, control 200 MHz. The
# domains are asynchronous to each other; every crossing is a common cell whose
# synchronizer flops are the only paths between them, so the clock groups are exclusive.
# Every data port has an input or output delay of 20 percent of its clock period against the
# clock of its domain.

# The flow takes the synthesis delay target from the first "set clk_period <value>" line: the
# core clock period is written so.
set clk_period 1600
set port_period 2560
set ctrl_period 5000
set io_pct 0.2

create_clock -name core_clk -period $clk_period [get_ports i_core_clk]
create_clock -name ctrl_clk -period $ctrl_period [get_ports i_ctrl_clk]

set groups [list [get_clocks core_clk] [get_clocks ctrl_clk]]
set nports [llength [get_ports {i_rx_clk[*]}]]
for {set p 0} {$p < $nports} {incr p} {
  create_clock -name rx_clk_$p -period $port_period [get_ports "i_rx_clk\[$p\]"]
  create_clock -name tx_clk_$p -period $port_period [get_ports "i_tx_clk\[$p\]"]
  lappend groups [get_clocks rx_clk_$p] [get_clocks tx_clk_$p]
}
set group_args {}
foreach g $groups {
  lappend group_args -group $g
}
set_clock_groups -asynchronous {*}$group_args

# Port delays, each against its own domain.
set_input_delay [expr $clk_period * $io_pct] -clock core_clk [get_ports i_core_rst_n]
set ctrl_in [get_ports {i_ctrl_rst_n i_inj_* i_trap_tready i_axi_*}]
set_input_delay [expr $ctrl_period * $io_pct] -clock ctrl_clk $ctrl_in
set ctrl_out [get_ports {o_inj_tready o_trap_* o_axi_* o_irq}]
set_output_delay [expr $ctrl_period * $io_pct] -clock ctrl_clk $ctrl_out
# The flattened netlist has one bus per MAC stream signal over all ports: bits 64*p+b of the
# data and 8*p+b of the keep belong to port p.
proc ita_bus_bits {name p w} {
  set bits {}
  for {set b 0} {$b < $w} {incr b} {
    lappend bits [get_ports "${name}\[[expr {$w * $p + $b}]\]"]
  }
  return $bits
}
for {set p 0} {$p < $nports} {incr p} {
  set rx_in [concat [get_ports "i_rx_rst_n\[$p\] i_rx_tvalid\[$p\] i_rx_tlast\[$p\]
    i_rx_tuser\[$p\]"] [ita_bus_bits i_rx_tdata $p 64] [ita_bus_bits i_rx_tkeep $p 8]]
  set_input_delay [expr $port_period * $io_pct] -clock rx_clk_$p $rx_in
  set tx_in [get_ports "i_tx_rst_n\[$p\] i_tx_tready\[$p\] i_tx_pause\[$p\]"]
  set_input_delay [expr $port_period * $io_pct] -clock tx_clk_$p $tx_in
  set tx_out [concat [get_ports "o_tx_tvalid\[$p\] o_tx_tlast\[$p\] o_tx_tuser\[$p\]"] \
    [ita_bus_bits o_tx_tdata $p 64] [ita_bus_bits o_tx_tkeep $p 8]]
  set_output_delay [expr $port_period * $io_pct] -clock tx_clk_$p $tx_out
}
