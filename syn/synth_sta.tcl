# Setup timing of a synthesized design at the slow corner, read by OpenSTA with its hierarchy:
# in make synth the top netlist and one netlist per unit (hierarchical synthesis, each unit
# its own flow run), in make synth-lab the whole-design netlist with each unit's top kept
# as its own module (keep_units.tcl). A cell's unit is the unit instance its name lies below.
# Environment: ITA_LIBS (slow-corner libraries, macros included), ITA_NETLIST (netlist files
# or glob patterns, each must match), ITA_TOP, ITA_SDC, ITA_OUT (report folder), ITA_NPATHS
# (endpoints searched for unit crossings).
#
# Before placement the netlist has no wire delay and no buffering: a net with many loads
# (a reset tree, a RAM address to many macro tiles) has the slew of one gate driving every
# pin. The reset trees are left out of this report: paths that start at a reset input port
# or at a flip-flop of a reset synchronizer are not timed here; they are timed after
# buffering in the layout flow. The reset synchronizers (ita_reset_sync) are found by
# structure, not by name: their flip-flops are the only ones of the design with an
# asynchronous clear or preset pin (house style: every other register is reset
# synchronously), and each must be one of the two flip-flops sync_r of such a cell, or the
# script stops. Every other path is timed. Every path line gives the largest fanout on its
# path so that an unbuffered net can be told.
#
# Reports: timing.rpt (WNS, TNS, worst slack, the worst paths of each clock), cross.rpt
# (paths whose logic lies in more than one unit, the named crossings), summary.txt (worst
# slack and TNS of the design, then WNS, TNS and worst slack per clock).
foreach v {ITA_LIBS ITA_NETLIST ITA_TOP ITA_SDC ITA_OUT ITA_NPATHS} {
  if {![info exists ::env($v)]} {
    error "synth_sta: $v not set"
  }
}
foreach lib $::env(ITA_LIBS) {
  read_liberty $lib
}
foreach pat $::env(ITA_NETLIST) {
  foreach f [lsort [glob $pat]] {
    read_verilog $f
  }
}
link_design $::env(ITA_TOP)
# A unit instance whose module no netlist defined would be linked as an empty black box
# (OpenSTA only warns): every instance of a unit module must hold cells.
foreach inst [get_cells -quiet u_esw*] {
  set ref [get_property $inst ref_name]
  if {[string match ita_* $ref] && [llength [get_cells -quiet [get_full_name $inst]/*]] == 0} {
    error "synth_sta: unit instance [get_full_name $inst] ($ref) has no cells: netlist missing"
  }
}
read_sdc $::env(ITA_SDC)

# Reset trees out of this report (see the header): the flip-flops with an asynchronous clear
# or preset pin, each checked to be a reset synchronizer's, and the reset input ports.
set rst_from {}
foreach reg [all_registers -cells] {
  set async 0
  foreach pin [get_pins -quiet -of_objects $reg -filter "direction==input"] {
    if {[get_property $pin lib_pin_name] in {RESET SET RESETN SETN CLR PRE CLRN PREN}} {
      set async 1
    }
  }
  if {!$async} {
    continue
  }
  set name [get_full_name $reg]
  if {![regexp {sync_r} $name]} {
    error "synth_sta: $name has an asynchronous clear or preset but is not a flip-flop\
      sync_r of a reset synchronizer"
  }
  lappend rst_from $reg
}
if {[llength $rst_from] == 0} {
  error "synth_sta: no reset synchronizer flip-flop (asynchronous clear) found"
}
set rst_ports [get_ports -quiet {*_rst_n*}]
if {[llength $rst_ports] == 0} {
  error "synth_sta: no reset input port found"
}
if {[llength $rst_from] > 0} {
  set_false_path -from $rst_from
}
if {[llength $rst_ports] > 0} {
  set_false_path -from $rst_ports
}

# Unit of an instance name: the unit instance below the switch top (u_esw/u_<unit>/..., or
# u_esw.u_<unit>/... where synthesis flattened the switch top into the wrapper), else "top".
proc ita_unit_of {name} {
  if {[regexp {^u_esw[./]u_([a-z]+)/} $name -> u]} {
    return $u
  }
  return top
}

proc ita_max_fanout {path} {
  set fo 0
  foreach pin [$path pins] {
    if {[get_property $pin direction] == "output"} {
      set net [get_nets -quiet -of_objects $pin]
      if {[llength $net] == 1} {
        set n [llength [get_pins -quiet -of_objects $net -filter "direction==input"]]
        if {$n > $fo} {
          set fo $n
        }
      }
    }
  }
  return $fo
}

set out $::env(ITA_OUT)
file mkdir $out
set fh [open $out/timing.rpt w]
puts $fh "Setup timing at the slow corner after synthesis, no wire delay, no buffering."
puts $fh "Not timed here: the paths from the [llength $rst_ports] reset input ports and\
  from the [llength $rst_from] flip-flops of the reset synchronizers (reset trees, timed\
  after buffering in the layout flow):"
foreach reg $rst_from {
  puts $fh "  [get_full_name $reg]"
}
puts $fh "Every other path is timed."
close $fh
report_tns -digits 1 >> $out/timing.rpt
report_wns -digits 1 >> $out/timing.rpt
report_worst_slack -max -digits 1 >> $out/timing.rpt
report_checks -path_delay max -group_path_count 3 -format full -fields {fanout} -digits 1 \
  >> $out/timing.rpt

# Crossings: the worst path to each of the worst ITA_NPATHS endpoints, and those whose
# combinational cells lie in two or more units (the top's own logic counted as "top").
set reg_names [dict create]
foreach r [all_registers -cells] {
  dict set reg_names [get_full_name $r] 1
}
set ends [find_timing_paths -path_delay max -group_path_count $::env(ITA_NPATHS) \
  -endpoint_path_count 1 -unique_paths_to_endpoint]
set fh [open $out/cross.rpt w]
puts $fh "Paths with logic in more than one unit, of the worst path to each of the worst\
  [llength $ends] endpoints (slow corner, ps). Columns: slack, unit chain of the\
  combinational cells, cells on the path, largest fanout, startpoint, endpoint."
set ncross 0
set chains [dict create]
set fanout_max 64
set low_fo_ws none
set low_fo_path none
foreach pe $ends {
  set path [$pe path]
  set pins [lreverse [$path pins]]
  # Pins in path order: the clock source, the launch register's clock and output pins, then
  # an input and an output pin per cell; or an input port, then the cells. The cells after
  # the launch point count; a cell's unit is that of its output pin.
  set first 0
  if {[llength $pins] > 1 && [dict exists $reg_names \
      [get_full_name [get_cells -quiet -of_objects [lindex $pins 1]]]]} {
    # A register launches the path: its output pin is the launch point.
    for {set i 1} {$i < [llength $pins]} {incr i} {
      if {[get_property [lindex $pins $i] direction] == "output"} {
        set first $i
        break
      }
    }
  }
  set start [get_full_name [lindex $pins $first]]
  set end [get_full_name [lindex $pins end]]
  set chain {}
  set ncell 0
  for {set i [expr {$first + 1}]} {$i < [llength $pins] - 1} {incr i} {
    set pin [lindex $pins $i]
    if {[get_property $pin direction] == "output"} {
      incr ncell
      set u [ita_unit_of [get_full_name $pin]]
      if {[lindex $chain end] != $u} {
        lappend chain $u
      }
    }
  }
  # Worst slack of the paths without a net of more than fanout_max loads (nets that the
  # layout buffers; before placement they have the slew of one gate driving every load).
  set fo [ita_max_fanout $path]
  if {$fo <= $fanout_max && ($low_fo_ws eq "none" || [$pe slack] * 1e12 < $low_fo_ws)} {
    set low_fo_ws [expr {[$pe slack] * 1e12}]
    set low_fo_path "$start -> $end"
  }
  if {[llength [lsort -unique $chain]] >= 2} {
    incr ncross
    set slack [format %.1f [expr {[$pe slack] * 1e12}]]
    set key [join $chain >]
    if {![dict exists $chains $key] || $slack < [lindex [dict get $chains $key] 0]} {
      dict set chains $key [list $slack $start $end]
    }
    puts $fh [format "%9s %-20s %3d %5d %s -> %s" $slack $key $ncell $fo $start $end]
  }
}
puts $fh "\nWorst slack per unit chain:"
dict for {key v} $chains {
  puts $fh [format "%9s %-20s %s -> %s" [lindex $v 0] $key [lindex $v 1] [lindex $v 2]]
}
close $fh

# The named crossings: the parser's ready into the aggregator.
set fh [open $out/cross.rpt a]
puts $fh "\nNamed crossings:"
close $fh
foreach {name pin} {"parser ready into the aggregator" u_prs/o_rdy} {
  set p [concat [get_pins -quiet u_esw/$pin] [get_pins -quiet u_esw.$pin]]
  if {[llength $p] != 1} {
    error "synth_sta: pin $pin of the switch top not found"
  }
  set fh [open $out/cross.rpt a]
  puts $fh "\n$name ($pin):"
  close $fh
  report_checks -path_delay max -through $p -format full -fields {fanout} -digits 1 \
    >> $out/cross.rpt
}

set ws [worst_slack -max]
set fh [open $out/summary.txt w]
puts $fh [format "worst_slack_ps %.1f" $ws]
puts $fh [format "tns_ps %.1f" [total_negative_slack -max]]
puts $fh "endpoints_searched [llength $ends]"
puts $fh "cross_unit_paths $ncross"
if {$low_fo_ws eq "none"} {
  puts $fh "worst_slack_fanout_le_${fanout_max}_ps none"
} else {
  puts $fh [format "worst_slack_fanout_le_%d_ps %.1f (%s)" $fanout_max $low_fo_ws $low_fo_path]
}
# Per clock (the path group of its capture clock): worst slack and total negative slack over
# the endpoints of the group (one path per endpoint). A clock without a timed path is listed
# with "none".
puts $fh "clocks [llength [all_clocks]]"
foreach clk [all_clocks] {
  set name [get_name $clk]
  set worst [find_timing_paths -path_delay max -path_group $name -group_path_count 1]
  if {[llength $worst] == 0} {
    puts $fh [format "clock %s wns_ps none tns_ps none failing_endpoints 0" $name]
    continue
  }
  set ws_c [expr {[[lindex $worst 0] slack] * 1e12}]
  set neg [find_timing_paths -path_delay max -path_group $name -group_path_count 1000000 \
    -endpoint_path_count 1 -unique_paths_to_endpoint -slack_max 0]
  set tns_c 0.0
  foreach pe $neg {
    set tns_c [expr {$tns_c + [$pe slack] * 1e12}]
  }
  puts $fh [format "clock %s wns_ps %.1f tns_ps %.1f failing_endpoints %d" $name \
    [expr {min($ws_c, 0.0)}] $tns_c [llength $neg]]
  puts $fh [format "clock %s worst_slack_ps %.1f" $name $ws_c]
}
close $fh
