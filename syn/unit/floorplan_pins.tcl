# Floorplan step of the unit flow (PRE_FLOORPLAN_TCL of syn/unit/config.mk): sizes the die
# of a unit whose ports need more edge than the die that CORE_UTILIZATION gives, and skips
# the floorplan's timing repair for a unit with many RAM macros (end of this file).
#
# The pin placer puts pins on the routing tracks of IO_PLACER_H (left and right edges) and
# IO_PLACER_V (top and bottom edges), by default at most one pin every second track. The
# die is made large enough that its pins take at most half of those positions (room for the
# corners and for the placer's spreading); where that asks for a larger die than the
# utilization target, the utilization is lowered to fit it. The core is square
# (CORE_ASPECT_RATIO 1 in the flow defaults).
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set dbu [$tech getDbUnitsPerMicron]

set npins 0
foreach bterm [$block getBTerms] {
  if {[[$bterm getNet] getSigType] ni {POWER GROUND}} {
    incr npins
  }
}
set area 0.0
foreach inst [$block getInsts] {
  set m [$inst getMaster]
  set area [expr {$area + double([$m getWidth]) * [$m getHeight] / ($dbu * $dbu)}]
}
# The floorplan step does not see the pin placer's settings: the platform's pin layers.
set pin_layers {}
foreach {v dflt} {IO_PLACER_H M4 IO_PLACER_V M5} {
  lappend pin_layers [expr {[info exists ::env($v)] ? $::env($v) : $dflt}]
}
set pitch 0.0
foreach l $pin_layers {
  set layer [$tech findLayer $l]
  if {$layer == "NULL"} {
    error "floorplan_pins: layer $l not found"
  }
  set p [expr {double([$layer getPitch]) / $dbu}]
  if {$p > $pitch} {
    set pitch $p
  }
}
# Positions on the four edges of a square core of side s: 4 * s / (2 * pitch); half used.
set side_pins [expr {$npins * 2.0 * $pitch * 2.0 / 4.0}]
set util $::env(CORE_UTILIZATION)
set side_util [expr {sqrt($area / ($util / 100.0))}]
puts "floorplan_pins: $npins pins, cell area [format %.1f $area] um2, core side for\
  utilization $util: [format %.1f $side_util] um, for the pins: [format %.1f $side_pins] um"
if {$side_pins > $side_util} {
  set ::env(CORE_UTILIZATION) [format %.2f [expr {100.0 * $area / ($side_pins * $side_pins)}]]
  puts "floorplan_pins: pin-limited, core utilization set to $::env(CORE_UTILIZATION)"
}

# A unit with more RAM macros than ITA_GRID_MIN_MACROS (default 64, the macro array of
# syn/unit/macro_grid.tcl) skips the floorplan's timing repair: before placement its nets to
# the macro pins are unbuffered, with slews of several nanoseconds, and the repair (sizing,
# pin swaps, no buffering) made no headway on them (chapter "Implementation"). A setup margin
# far below any slack leaves repair_timing nothing to repair in this step only; placement,
# clock-tree synthesis and global routing repair with the flow's settings.
set nmacros [llength [find_macros]]
set grid_min [expr {[info exists ::env(ITA_GRID_MIN_MACROS)] ? $::env(ITA_GRID_MIN_MACROS) : 64}]
if {$nmacros > $grid_min} {
  set ::env(SETUP_SLACK_MARGIN) -1000000
  puts "floorplan_pins: $nmacros macros, the floorplan's timing repair is skipped"
}
