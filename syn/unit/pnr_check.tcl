# Sign-off checks of one routed unit (make pnr), run by the flow's "run" step after its final
# report: every signal net routed, no router DRC violation, no negative setup or hold slack
# at each corner of CORNERS (slow WC and fast BC), with propagated clocks and the parasitics
# that the final report extracted (6_final.spef; the global-route estimate only where the
# flow wrote no SPEF, and the result says which). Writes pnr_check.txt into the reports
# folder: one line per figure and a last line "pnr_check: PASS" or "pnr_check: FAIL"; a
# missing file or figure is a failure.
source $::env(SCRIPTS_DIR)/load.tcl
set rpt $::env(REPORTS_DIR)/pnr_check.txt
file delete -force $rpt
set lines {}
set fail 0
proc note {msg} {
  upvar lines lines
  lappend lines $msg
  puts "pnr_check: $msg"
}

foreach f [list 6_final.odb 6_final.sdc] {
  if {![file exists $::env(RESULTS_DIR)/$f]} {
    note "missing $::env(RESULTS_DIR)/$f"
    set fail 1
  }
}
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {!$fail} {
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  set spef $::env(RESULTS_DIR)/6_final.spef
  if {[file exists $spef]} {
    read_spef $spef
    note "parasitics: extracted (6_final.spef)"
  } else {
    estimate_parasitics -global_routing
    note "parasitics: global-route estimate (no 6_final.spef)"
  }

  # Router DRC: the detailed router's violation report.
  if {![file exists $drc_file]} {
    note "missing $drc_file"
    set fail 1
  } else {
    set n 0
    set fh [open $drc_file r]
    while {[gets $fh line] >= 0} {
      if {[regexp {^\s*violation type} $line]} {
        incr n
      }
    }
    close $fh
    note "drc_violations $n"
    if {$n > 0} {
      set fail 1
    }
  }

  # Signal nets with two or more pins and no routed wire.
  set unrouted 0
  set nets 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
      continue
    }
    incr nets
    if {[$net getWire] == "NULL"} {
      incr unrouted
    }
  }
  note "signal_nets $nets unrouted $unrouted"
  if {$unrouted > 0 || $nets == 0} {
    set fail 1
  }

  # Setup and hold at each corner.
  foreach corner $::env(CORNERS) {
    foreach {kind flag} {setup -max hold -min} {
      set ws [worst_slack $flag -corner $corner]
      note [format "%s_%s_worst_slack_ps %.1f" $corner $kind $ws]
      if {$ws < 0} {
        set fail 1
      }
    }
    report_checks -path_delay max -corner $corner -format full_clock_expanded \
      -fields {slew cap fanout} -digits 1 >> $::env(REPORTS_DIR)/pnr_check_paths.rpt
    report_checks -path_delay min -corner $corner -format full_clock_expanded \
      -fields {slew cap fanout} -digits 1 >> $::env(REPORTS_DIR)/pnr_check_paths.rpt
  }
}

lappend lines [expr {$fail ? "pnr_check: FAIL" : "pnr_check: PASS"}]
set fh [open $rpt w]
puts $fh [join $lines "\n"]
close $fh
puts [lindex $lines end]
