#!/usr/bin/env bash
# Per-unit table of a whole-design synthesis (make synth, make synth-lab): reads the Yosys
# statistics that the flow writes (synth_stat.txt; each unit's top is its own module, see
# keep_units.tcl) and prints, per unit, the cells (macros included), the flip-flops among
# them, the RAM macros and the cell area in um2; "top" is the logic of the top levels outside
# the units (reset synchronizers, response gathering). Where synthesis kept submodules of a
# unit as modules of their own (hierarchical synthesis, syn/edge/config.mk), their figures
# are added to the unit: a module is a unit's when its instance path (the part of the module
# name after "$") lies below the instance path of the unit's top. Usage: unit_table.sh
# STAT_FILE. Fails when the file, a unit's module or its cell line is missing, or when the
# units and the top do not add up to the design total that Yosys prints.
set -u
stat=$1
units="ctl ing prs rsv em bm qm sch ped obs"
# Units kept when the top level has them (keep_units.tcl).
units_opt="lpm mcr"
if [ ! -f "$stat" ]; then
  echo "unit_table: $stat missing" >&2
  exit 1
fi
awk -v units="$units" -v units_opt="$units_opt" '
  # Figures of each module are kept until every unit top is known (the order of the modules
  # in the file is not that of the hierarchy).
  function flush() {
    if (mod == "") return
    nm++; mname[nm] = mod; mc[nm] = c; mf[nm] = f; mm[nm] = m; ma_[nm] = a
    if (match(mod, /^\\?ita_[a-z]+\$/)) {
      name = substr(mod, 1, RLENGTH - 1); sub(/^\\/, "", name); sub(/^ita_/, "", name)
      if (name in want) { seen[name]++; upath[name] = substr(mod, RLENGTH + 1) }
    }
    mod = ""; c = 0; f = 0; m = 0; a = 0
  }
  # Unit of module k: the unit whose top it is, or whose top instance path is a prefix of
  # its instance path; else "top".
  function unit_of(k,    mp, i, u, pl) {
    mp = mname[k]; sub(/^\\/, "", mp)
    if (index(mp, "$") == 0) return "top"
    if (match(mp, /^ita_[a-z]+\$/)) {
      u = substr(mp, 5, RLENGTH - 5)
      if (u in upath && substr(mp, RLENGTH + 1) == upath[u]) return u
    }
    mp = substr(mp, index(mp, "$") + 1)
    for (i = 1; i <= n + no; i++) {
      u = ul[i]
      if (!(u in upath)) continue
      pl = length(upath[u]) + 1
      if (substr(mp, 1, pl) == upath[u] ".") return u
    }
    return "top"
  }
  BEGIN {
    n = split(units, ul, " "); for (i = 1; i <= n; i++) { want[ul[i]] = 1; need[ul[i]] = 1 }
    no = split(units_opt, uo, " ")
    for (i = 1; i <= no; i++) { want[uo[i]] = 1; ul[n + i] = uo[i] }
  }
  /^=== design hierarchy ===/ { flush(); hier = 1; next }
  /^=== .* ===$/ { flush(); mod = $2; c = 0; f = 0; m = 0; a = 0; next }
  hier && $3 == "cells" { total = $1; total_area = $2 }
  !hier && mod != "" && $3 == "cells" { c = $1 }
  !hier && mod != "" && /Chip area for module/ { a = $NF }
  !hier && mod != "" && NF == 3 && $1 ~ /^[0-9]+$/ && $3 ~ /^(DFF|SDF|ASYNC_DFF)/ { f += $1 }
  !hier && mod != "" && NF == 3 && $1 ~ /^[0-9]+$/ && $3 ~ /^fake(ram|regfile)/ { m += $1 }
  END {
    flush()
    for (k = 1; k <= nm; k++) {
      u = unit_of(k); cells[u] += mc[k]; flops[u] += mf[k]; macros[u] += mm[k]; area[u] += ma_[k]
    }
    bad = 0
    for (i = 1; i <= n + no; i++) if (seen[ul[i]] > 1 || (need[ul[i]] && seen[ul[i]] != 1)) {
      printf "unit_table: unit %s: %d modules found, 1 expected\n", ul[i], \
        seen[ul[i]] > "/dev/stderr"
      bad = 1
    }
    if (total == "") { print "unit_table: design total missing" > "/dev/stderr"; bad = 1 }
    if (bad) exit 1
    printf "%-5s %9s %9s %7s %12s\n", "unit", "cells", "flops", "macros", "area_um2"
    sum = 0
    for (i = 1; i <= n + no + 1; i++) {
      u = (i <= n + no) ? ul[i] : "top"
      if (i <= n + no && !need[u] && !seen[u]) continue
      printf "%-5s %9d %9d %7d %12.1f\n", u, cells[u], flops[u], macros[u], area[u]
      sum += cells[u]; fl += flops[u]; ma += macros[u]; ar += area[u]
    }
    printf "%-5s %9d %9d %7d %12.1f\n", "all", sum, fl, ma, ar
    if (sum != total) {
      printf "unit_table: units add up to %d cells, the design has %d\n", sum, total > "/dev/stderr"
      exit 1
    }
  }' "$stat"
