#!/usr/bin/env bash
# Prints one line of setup-timing figures per unit from the OpenROAD flow reports that
# make synth-unit leaves. Usage: summary.sh WORK_HOME STAGE UNIT... (STAGE synth, floorplan,
# place, cts or grt). At STAGE synth (the flow stopped after synthesis) the line has the
# synthesis figures only: cells (macros included), flip-flops, RAM macros and cell area in
# um2; there is no timing at that step. Otherwise the figures are: cells after synthesis (macros included) and flip-flops among them,
# worst negative slack, total negative slack and worst slack (ps, slow corner, all path groups),
# and of the worst of the reported paths (one per clock group) its group, startpoint,
# endpoint and cells (buffers included, the startpoint's own cell not counted). A missing
# report or report section is an error, never an empty figure; a negative worst slack makes
# the exit status 1 too, after every line is printed.
set -u
work=$1
stage=$2
shift 2
case $stage in
  synth) rpt="" ;;
  floorplan) rpt=2_floorplan_final.rpt ;;
  place) rpt=3_detailed_place.rpt ;;
  cts) rpt=4_cts_final.rpt ;;
  grt) rpt=5_global_route.rpt ;;
  *) echo "summary: unknown stage $stage" >&2; exit 2 ;;
esac
fail=0
if [ "$stage" = synth ]; then
  printf '%-4s %8s %6s %7s %10s\n' unit cells flops macros area_um2
  for u in "$@"; do
    st=$work/reports/asap7/ita_unit_$u/ita/synth_stat.txt
    if [ ! -f "$st" ]; then
      echo "summary: $u: $st missing" >&2
      fail=1
      continue
    fi
    # The unit's wrapper is flattened: one module, its figures the design's.
    if ! awk -v u="$u" '
      $3 == "cells" && cells == "" { cells = $1 }
      NF == 3 && $1 ~ /^[0-9]+$/ && $3 ~ /^(DFF|SDF|ASYNC_DFF)/ { flops += $1 }
      NF == 3 && $1 ~ /^[0-9]+$/ && $3 ~ /^fake(ram|regfile)/ { macros += $1 }
      /Chip area for (top )?module/ && area == "" { area = $NF }
      END {
        if (cells == "" || area == "") exit 1
        printf "%-4s %8d %6d %7d %10.1f\n", u, cells, flops, macros, area
      }' "$st"; then
      echo "summary: $u: cell count or area not found in $st" >&2
      fail=1
    fi
  done
  exit $fail
fi
printf '%-4s %8s %6s %9s %10s %9s %-9s %3s %5s  %s -> %s\n' unit cells flops wns tns worst \
  group corner depth start end
for u in "$@"; do
  dir=$work/reports/asap7/ita_unit_$u/ita
  if [ ! -f "$dir/synth_stat.txt" ] || [ ! -f "$dir/$rpt" ]; then
    echo "summary: $u: report missing under $dir" >&2
    fail=1
    continue
  fi
  cells=$(awk '$3 == "cells" { print $1; exit }' "$dir/synth_stat.txt")
  flops=$(awk '$3 ~ /^DFF|^SDF|^ASYNC_DFF/ { n += $1 } END { print n + 0 }' "$dir/synth_stat.txt")
  if ! line=$(awk -v u="$u" -v cells="$cells" -v flops="$flops" '
    # The max section holds one path per clock group; the worst of them is reported.
    function endpath() {
      if (st != "" && sl != "" && (best == "" || sl + 0 < best + 0)) {
        best = sl; bst = st; ben = en; bgrp = grp; bcorner = corner
        bdepth = (st ~ /^i_/) ? depth : depth - 1
      }
      st = ""; sl = ""; depth = 0
    }
    /report_tns$/ { sec = "tns" }
    /report_wns$/ { sec = "wns" }
    /report_worst_slack$/ { sec = "worst" }
    /report_checks -path_delay max$/ { sec = "max" }
    /^=====/ && sec == "max" && got_start { endpath(); sec = "" }
    sec == "tns" && $1 == "tns" { tns = $3 }
    sec == "wns" && $1 == "wns" { wns = $3 }
    sec == "worst" && $1 == "worst" { worst = $4 }
    sec == "max" && /^Startpoint:/ { endpath(); st = $2; got_start = 1; arr = 1 }
    sec == "max" && /^Endpoint:/ { en = $2 }
    sec == "max" && /^Path Group:/ { grp = $3 }
    sec == "max" && /^Corner:/ { corner = $2 }
    sec == "max" && /data arrival time/ { arr = 0 }
    sec == "max" && /slack \(/ { sl = $1 }
    sec == "max" && arr && /^ +[0-9]+ / && /\)$/ && !/\((in|out)\)$/ { depth++ }
    END {
      if (sec == "max") endpath()
      if (tns == "" || wns == "" || worst == "" || best == "") exit 1
      printf "%-4s %8s %6s %9s %10s %9s %-9s %3s %5d  %s -> %s\n", u, cells, flops, wns, \
        tns, worst, bgrp, bcorner, bdepth, bst, ben
    }' "$dir/$rpt"); then
    echo "summary: $u: a section of $dir/$rpt is missing or not parsed" >&2
    fail=1
    continue
  fi
  echo "$line"
  if awk -v l="$line" 'BEGIN { split(l, f, " "); exit !(f[4] + 0 < 0) }'; then
    echo "summary: $u: negative worst setup slack at the $stage stage" >&2
    fail=1
  fi
done
exit $fail
