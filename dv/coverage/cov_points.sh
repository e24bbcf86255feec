#!/usr/bin/env bash
# The test plan's cover points against the top-level runs. Reads the covergroup items
# (``cg_<group>.<item>``, first column of the table) of the section "Cover points" of the
# top-level test plan (TESTPLAN), runs dv/tb/top/cov_report.sh on the run folders given
# ($(BUILD)/test/top_<cfg>) and fails when a listed item has no bin hit in any of them or is
# missing from the report. Which bins may stay unhit is given in the test plan in prose only;
# bins are not checked one by one.
# Usage: cov_points.sh TESTPLAN DIR...
# Fails also when the section or its table is not found, no folder is given, or
# cov_report.sh fails (no data file, a line it cannot read).
set -euo pipefail
[ $# -ge 1 ] || { echo "usage: $0 TESTPLAN DIR..." >&2; exit 2; }
plan=$1; shift
[ -f "$plan" ] || { echo "cov_points: test plan $plan missing" >&2; exit 1; }
if [ $# -eq 0 ]; then
  echo "cov_points: no top-level run folder (make coverage needs TB=top runs)" >&2; exit 1
fi
items=$(awk '
  /^Cover points$/ { getline u; if (u ~ /^-+$/) { on = 1; next } }
  on && prev != "" && /^[-=~^]+$/ && length($0) >= length(prev) { exit }
  on && /^   \* - ``cg_[a-z0-9_]+\.[a-z0-9_]+``$/ {
    s = $0; gsub(/^   \* - ``|``$/, "", s); print s
  }
  { prev = $0 }' "$plan")
if [ -z "$items" ]; then
  echo "cov_points: no cover point list in section Cover points of $plan" >&2; exit 1
fi
if ! rep=$(dv/tb/top/cov_report.sh "$@"); then
  echo "$rep"; echo "cov_points: FAILED: cov_report.sh failed" >&2; exit 1
fi
echo "$rep"
st=0
for it in $items; do
  hits=$(echo "$rep" | awk -v it="$it" '$1 == it && $3 == "/" { h += $2; n++ }
    END { print n ? h : "none" }')
  case $hits in
    none) echo "cov_points: $it of the test plan is not in the coverage data"; st=1 ;;
    0) echo "cov_points: $it: no bin hit by any run"; st=1 ;;
    *) echo "cov_points: $it: hit ($hits bins hit, summed over the folders)" ;;
  esac
done
[ $st -eq 0 ] && echo "cov_points: PASS: $(echo $items | wc -w) cover points of the test plan hit" \
  || echo "cov_points: FAILED"
exit $st
