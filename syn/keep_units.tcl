# Yosys step of make synth and make synth-lab, read by the flow after elaboration (as its
# SYNTH_CANONICALIZE_TCL): keeps the top module of every unit as its own module, so that
# synthesis flattens each unit into one module (make synth-lab) or into its top and the
# large submodules that hierarchical synthesis keeps (make synth, syn/edge/config.mk), and the
# cell statistics and the netlist give the figures per unit. Read-slang names an elaborated module "<module>$<instance path>", so a
# unit's top is the one module whose name is "ita_<unit>$...". The units of the first
# release must all be found (a per-unit table without one would be silently short); the
# prefix engine and the replicator are kept when the top level has them.
set ita_units {ctl ing prs rsv em bm qm sch ped obs}
set ita_units_opt {lpm mcr}
foreach u [concat $ita_units $ita_units_opt] {
  set mods [string trim [yosys tee -q -s result.string select -list-mod "ita_${u}\$*"]]
  if {[llength $mods] == 0} {
    if {[lsearch -exact $ita_units $u] >= 0} {
      error "keep_units: no module for unit $u (ita_${u}\$*)"
    }
    continue
  }
  yosys setattr -mod -set keep_hierarchy 1 "ita_${u}\$*"
}
