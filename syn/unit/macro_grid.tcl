# Macro placement of a unit with many RAM macros (the flow's MACRO_PLACEMENT_TCL, sourced by
# its macro placement step before the macro placer): when the unit has more than
# ITA_GRID_MIN_MACROS macros (default 64), every macro is placed in a regular array over the
# core and fixed, so that the macro placer, which then finds no unplaced macro, does nothing.
# Fewer macros are left to the macro placer.
#
# The array: macros sorted by master, then by instance name in dictionary order (the tiles of
# one RAM wrapper stay together, by depth index, then width index), packed left to right in
# shelves, each macro with its placement halo (MACRO_PLACE_HALO) and a channel of
# ITA_GRID_CHANNEL um (default 4) on its right and above it; the space left in the core is
# shared out evenly between the shelves and between the macros of a shelf, so that the
# channels of standard cells run through the whole core. Locations are snapped to the
# placement sites and rows. The step fails when the array does not fit in the core.

set ita_macros [find_macros]
set ita_min 64
if { [env_var_exists_and_non_empty ITA_GRID_MIN_MACROS] } {
  set ita_min $::env(ITA_GRID_MIN_MACROS)
}
if { [llength $ita_macros] <= $ita_min } {
  puts "macro_grid: [llength $ita_macros] macros, left to the macro placer"
} else {
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set core [$block getCoreArea]
  set xmin [$core xMin]
  set ymin [$core yMin]
  set xmax [$core xMax]
  set ymax [$core yMax]
  set row [lindex [$block getRows] 0]
  set site_w [[$row getSite] getWidth]
  set row_h [[$row getSite] getHeight]
  set row_y0 [lindex [$row getOrigin] 1]
  lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
  set chan 4
  if { [env_var_exists_and_non_empty ITA_GRID_CHANNEL] } {
    set chan $::env(ITA_GRID_CHANNEL)
  }
  set hx [expr { round($halo_x * $dbu) }]
  set hy [expr { round($halo_y * $dbu) }]
  set ch [expr { round($chan * $dbu) }]

  set named {}
  foreach m $ita_macros {
    lappend named [list [[$m getMaster] getName] [$m getName] $m]
  }
  set named [lsort -dictionary -index 1 $named]
  set named [lsort -dictionary -index 0 $named]

  # (lsort is stable: the name order stays within a master.)
  # Shelves: each a list of {inst width} with its height; widths and heights with halo and
  # channel.
  set shelves {}
  set shelf {}
  set shelf_h 0
  set x $xmin
  foreach e $named {
    set m [lindex $e 2]
    set w [expr { [[$m getMaster] getWidth] + 2 * $hx + $ch }]
    set h [expr { [[$m getMaster] getHeight] + 2 * $hy + $ch }]
    if { $x + $w > $xmax && [llength $shelf] > 0 } {
      lappend shelves [list $shelf $shelf_h]
      set shelf {}
      set shelf_h 0
      set x $xmin
    }
    if { $x + $w > $xmax } {
      error "macro_grid: [$m getName] is wider than the core"
    }
    lappend shelf [list $m $w]
    set x [expr { $x + $w }]
    set shelf_h [expr { max($shelf_h, $h) }]
  }
  if { [llength $shelf] > 0 } {
    lappend shelves [list $shelf $shelf_h]
  }
  set total_h 0
  foreach s $shelves {
    set total_h [expr { $total_h + [lindex $s 1] }]
  }
  set core_h [expr { $ymax - $ymin }]
  if { $total_h > $core_h } {
    error [format "macro_grid: %d macros need %.1f um of core height, the core has %.1f um" \
      [llength $named] [expr { double($total_h) / $dbu }] [expr { double($core_h) / $dbu }]]
  }
  set gap_y [expr { ($core_h - $total_h) / [llength $shelves] }]

  set y $ymin
  set placed 0
  foreach s $shelves {
    lassign $s items sh
    set used 0
    foreach it $items {
      set used [expr { $used + [lindex $it 1] }]
    }
    set gap_x [expr { ($xmax - $xmin - $used) / [llength $items] }]
    set x $xmin
    foreach it $items {
      lassign $it m w
      set px [expr { $x + $hx + $gap_x / 2 }]
      set py [expr { $y + $hy + $gap_y / 2 }]
      set px [expr { $xmin + (($px - $xmin) / $site_w) * $site_w }]
      set py [expr { $row_y0 + (($py - $row_y0) / $row_h) * $row_h }]
      $m setOrient R0
      $m setLocation $px $py
      $m setPlacementStatus FIRM
      incr placed
      set x [expr { $x + $w + $gap_x }]
    }
    set y [expr { $y + $sh + $gap_y }]
  }
  set extra [expr { double($gap_y) / $dbu }]
  puts [format "macro_grid: %d macros placed in %d shelves (channel %.1f um, %s %.1f um)" \
    $placed [llength $shelves] $chan "extra between shelves" $extra]
}
