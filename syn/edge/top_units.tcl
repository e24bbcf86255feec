# Yosys step of make synth's top-level run (syn/edge/config.mk, read by the flow after
# elaboration as its SYNTH_CANONICALIZE_TCL): every unit is a black box here, an instance of
# the unit's module (ita_<unit>) with the parameters of the top level. The parameters are
# taken off these instances so that the netlist is plain structural Verilog that the timing
# step links with each unit's own netlist (make synth renames the unit wrapper's module,
# ita_unit_<unit>, to ita_<unit>; the wrapper's ports are the unit's ports, unchanged).
# Every unit must be found as exactly one instance: a missing one would leave the assembled
# design short.
set ita_units {ctl ing prs rsv lpm em bm mcr qm sch ped obs}
foreach u $ita_units {
  set cells [string trim [yosys tee -q -s result.string select -list "*/t:ita_${u}"]]
  if {[llength $cells] != 1} {
    error "top_units: expected one instance of ita_${u}, found [llength $cells]"
  }
  set dump [yosys tee -q -s result.string dump "*/t:ita_${u}"]
  set names {}
  foreach {all name} [regexp -all -inline -line {^\s*parameter \\(\S+)} $dump] {
    lappend names $name
  }
  foreach name [lsort -unique $names] {
    yosys setparam -unset $name "*/t:ita_${u}"
  }
}
