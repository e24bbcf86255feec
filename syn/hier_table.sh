#!/usr/bin/env bash
# Per-unit table of the hierarchical Edge-switch synthesis (make synth): each unit from the
# Yosys statistics of its own run (UNIT_WORK/reports/asap7/ita_unit_<unit>/ita/synth_stat.txt,
# the unit's wrapper flattened into one module), the top level from the statistics of the
# top-level run (TOP_STAT; the units are black boxes there, their instances not counted).
# Prints, per unit, the cells (macros included), the flip-flops among them, the RAM macros
# and the cell area in um2, then "top" and "all". Usage: hier_table.sh UNIT_WORK TOP_STAT
# UNIT... Fails when a statistics file, its cell count or its area is missing, or when the
# top's black-box instances are not one per unit.
set -u
work=$1
top=$2
shift 2
fail=0
printf '%-4s %9s %7s %7s %12s\n' unit cells flops macros area_um2
figures() {
  awk -v name="$1" -v bb="$2" '
    $3 == "cells" && cells == "" { cells = $1 }
    NF == 3 && $1 ~ /^[0-9]+$/ && $3 ~ /^(DFF|SDF|ASYNC_DFF)/ { flops += $1 }
    NF == 3 && $1 ~ /^[0-9]+$/ && $3 ~ /^fake(ram|regfile)/ { macros += $1 }
    NF == 3 && $1 ~ /^[0-9]+$/ && $2 == "-" && $3 ~ bb { boxes += $1 }
    /Chip area for (top )?module/ && area == "" { area = $NF }
    END {
      if (cells == "" || area == "") exit 1
      printf "%-4s %9d %7d %7d %12.1f\n", name, cells - boxes, flops, macros, area
      if (bb != "^$") print boxes > "/dev/stderr"
    }' "$3"
}
rows=""
for u in "$@"; do
  st=$work/reports/asap7/ita_unit_$u/ita/synth_stat.txt
  if [ ! -f "$st" ]; then
    echo "hier_table: $u: $st missing" >&2
    fail=1
    continue
  fi
  if ! r=$(figures "$u" '^$' "$st"); then
    echo "hier_table: $u: cell count or area not found in $st" >&2
    fail=1
    continue
  fi
  rows="$rows$r"$'\n'
done
if [ ! -f "$top" ]; then
  echo "hier_table: $top missing" >&2
  exit 1
fi
bb="^ita_($(echo "$@" | tr ' ' '|'))$"
boxes=$(mktemp)
if ! r=$(figures top "$bb" "$top" 2>"$boxes"); then
  echo "hier_table: cell count or area not found in $top" >&2
  rm -f "$boxes"
  exit 1
fi
if [ "$(cat "$boxes")" != "$#" ]; then
  echo "hier_table: $top: $(cat "$boxes") unit instances, expected $#" >&2
  fail=1
fi
rm -f "$boxes"
rows="$rows$r"$'\n'
printf '%s' "$rows"
printf '%s' "$rows" | awk '{ c += $2; f += $3; m += $4; a += $5 }
  END { printf "%-4s %9d %7d %7d %12.1f\n", "all", c, f, m, a }'
exit $fail
