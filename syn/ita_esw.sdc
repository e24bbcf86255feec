# Timing constraints of Itasca-ESW for the ASAP7 flow (time unit: ps).
# Clocks of the specification: core 625 MHz, MAC ports 390.625 MHz, control 200 MHz. The
# domains are asynchronous to each other; every crossing is a common cell, constrained as
# such below (clock-domain crossings).
# Every data port has against the clock of its domain a maximum input or output delay of 20
# percent of its clock period (setup) and a minimum delay of 0 (hold: an input may change at
# the clock edge itself). Every clock has an uncertainty for setup and for hold (the source's
# jitter and the skew between the clock trees of units laid out one by one). Inputs are
# driven by the platform's synthesis driver cell, outputs carry a library load (end of file).

# The flow takes the synthesis delay target from the first "set clk_period <value>" line: the
# core clock period is written so.
set clk_period 1600
set port_period 2560
set ctrl_period 5000
set io_pct 0.2
# Clock uncertainty (ps): setup, hold.
set unc_setup 50
set unc_hold 25

create_clock -name core_clk -period $clk_period [get_ports i_core_clk]
create_clock -name ctrl_clk -period $ctrl_period [get_ports i_ctrl_clk]

set nports [llength [get_ports {i_rx_clk[*]}]]
for {set p 0} {$p < $nports} {incr p} {
  create_clock -name rx_clk_$p -period $port_period [get_ports "i_rx_clk\[$p\]"]
  create_clock -name tx_clk_$p -period $port_period [get_ports "i_tx_clk\[$p\]"]
}

# -----------------------------------------------------------------------------------------
# Clock-domain crossings. The domains are asynchronous to each other and every crossing is a
# common cell (gray-pointer FIFO, handshake synchronizer, two-flop synchronizer), so instead
# of cutting every path between the clocks with clock groups, the crossings get what a
# production design gives them, each found by the register names of its common cell:
# - the first flop of every two-flop synchronizer (ita_sync_2ff register meta_r, in the
#   instances named *_sync and *_lvl): the gray-coded FIFO pointers, the handshake request
#   and acknowledge toggles and the synchronized levels. Maximum delay, data path only (clock
#   latency ignored, no hold check), of the shortest clock period of the design, so that the
#   bits of a gray pointer arrive within one cycle of either clock of each other;
# - the handshake data (ita_cdc_handshake register src_data_r to the destination register
#   it feeds), stable from capture until acknowledge: the same bound;
# - the storage of a gray-pointer FIFO built in flops (ita_async_fifo: the flop array mem_r of
#   its ita_ram_2c to the read register it feeds), read only after the write pointer crossed:
#   the same bound. The destination registers are found as the registers that the source
#   registers feed (synthesis may name them after the nets they drive), the source
#   registers' own enable feedback left out;
# - the asynchronous reset pins of the reset synchronizers (ita_reset_sync register sync_r):
#   false path, as the reset asserts asynchronously by design and its release is retimed by
#   the synchronizer's two flops.
# Any other path between two clocks is timed as a synchronous path: an unsynchronized
# crossing then shows as a failing path instead of being hidden by a clock group.
set cdc_max [expr {min($clk_period, $port_period, $ctrl_period)}]
proc ita_cells {pats} {
  set cells {}
  foreach p $pats {
    set cells [concat $cells [get_cells -hierarchical -quiet $p]]
  }
  return $cells
}
set cdc_sync [ita_cells {*_sync.meta_r* *_lvl.meta_r*}]
if {[llength [all_clocks]] > 1 && [llength $cdc_sync] == 0} {
  error "SDC: more than one clock but no synchronizer (ita_sync_2ff meta_r) found"
}
if {[llength $cdc_sync] > 0} {
  set_max_delay $cdc_max -ignore_clock_latency -to $cdc_sync
  set_false_path -hold -to $cdc_sync
}
# Registers fed by the registers in cells through logic (a walk of the netlist forward from
# their outputs, at most 16 cells deep), the registers in cells left out.
proc ita_fed_regs {cells} {
  set regs [dict create]
  foreach r [all_registers -cells] {
    dict set regs [get_full_name $r] 1
  }
  set seen [dict create]
  foreach c $cells {
    dict set seen [get_full_name $c] 1
  }
  set out {}
  set front [get_pins -quiet -of_objects $cells -filter "direction==output"]
  for {set d 0} {$d < 16 && [llength $front] > 0} {incr d} {
    set next {}
    foreach net [get_nets -quiet -of_objects $front] {
      foreach ld [get_pins -quiet -of_objects $net -filter "direction==input"] {
        set inst [get_cells -quiet -of_objects $ld]
        if {[llength $inst] != 1} {
          continue
        }
        set n [get_full_name $inst]
        if {[dict exists $seen $n]} {
          continue
        }
        dict set seen $n 1
        if {[dict exists $regs $n]} {
          lappend out $inst
        } else {
          set next [concat $next [get_pins -quiet -of_objects $inst -filter "direction==output"]]
        }
      }
    }
    set front $next
  }
  return $out
}
set hs_from [ita_cells {*.src_data_r*}]
if {[llength $hs_from] > 0} {
  set hs_to [ita_fed_regs $hs_from]
  set_max_delay $cdc_max -ignore_clock_latency -from $hs_from -to $hs_to
  set_false_path -hold -from $hs_from -to $hs_to
}
# FIFO storage in flops: the flop array of the RAM of each gray-pointer FIFO, the FIFO found
# by its read pointer register rptr_gray_r.
set fifo_pfx {}
foreach c [ita_cells {*.rptr_gray_r*}] {
  lappend fifo_pfx [regsub {rptr_gray_r.*$} [get_full_name $c] {}]
}
set fifo_pfx [lsort -unique $fifo_pfx]
set fifo_mem {}
foreach c [ita_cells {*.u_ram.g_flops.mem_r*}] {
  set n [get_full_name $c]
  foreach p $fifo_pfx {
    if {[string first "${p}u_ram.g_flops.mem_r" $n] == 0} {
      lappend fifo_mem $c
      break
    }
  }
}
if {[llength $fifo_mem] > 0} {
  set fifo_rd [ita_fed_regs $fifo_mem]
  set_max_delay $cdc_max -ignore_clock_latency -from $fifo_mem -to $fifo_rd
  set_false_path -hold -from $fifo_mem -to $fifo_rd
}
set rst_pins {}
foreach c [ita_cells {*rst*.sync_r*}] {
  foreach p [get_pins -quiet -of_objects $c] {
    if {[get_property $p lib_pin_name] in {RESET SET RESETN SETN}} {
      lappend rst_pins $p
    }
  }
}
if {[llength $rst_pins] > 0} {
  set_false_path -to $rst_pins
}


# Port delays, each against its own domain: maximum io_pct of the period, minimum 0.
proc ita_in_delay {period clk ports} {
  global io_pct
  set_input_delay -max [expr {$period * $io_pct}] -clock $clk $ports
  set_input_delay -min 0 -clock $clk $ports
}
proc ita_out_delay {period clk ports} {
  global io_pct
  set_output_delay -max [expr {$period * $io_pct}] -clock $clk $ports
  set_output_delay -min 0 -clock $clk $ports
}
ita_in_delay $clk_period core_clk [get_ports i_core_rst_n]
set ctrl_in [get_ports {i_ctrl_rst_n i_inj_* i_trap_tready i_axi_*}]
ita_in_delay $ctrl_period ctrl_clk $ctrl_in
set ctrl_out [get_ports {o_inj_tready o_trap_* o_axi_* o_irq}]
ita_out_delay $ctrl_period ctrl_clk $ctrl_out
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
  ita_in_delay $port_period rx_clk_$p $rx_in
  set tx_in [get_ports "i_tx_rst_n\[$p\] i_tx_tready\[$p\] i_tx_pause\[$p\]"]
  ita_in_delay $port_period tx_clk_$p $tx_in
  set tx_out [concat [get_ports "o_tx_tvalid\[$p\] o_tx_tlast\[$p\] o_tx_tuser\[$p\]"] \
    [ita_bus_bits o_tx_tdata $p 64] [ita_bus_bits o_tx_tkeep $p 8]]
  ita_out_delay $port_period tx_clk_$p $tx_out
}

set_clock_uncertainty -setup $unc_setup [all_clocks]
set_clock_uncertainty -hold $unc_hold [all_clocks]

# Driver and load: every data input driven by BUFx2 (the platform's synthesis driver cell),
# every output loaded by the inputs of four BUFx2 (read from the library; a missing cell is
# an error, not a port without load).
set drv_cell BUFx2_ASAP7_75t_R
set drv_pins [get_lib_pins -quiet */$drv_cell/A]
if {[llength $drv_pins] == 0} {
  error "SDC: library cell $drv_cell not found (driver and load of the ports)"
}
set port_load [expr {4.0 * [get_property [lindex $drv_pins 0] capacitance]}]
set_driving_cell -lib_cell $drv_cell -pin Y [all_inputs -no_clocks]
set_load $port_load [all_outputs]
