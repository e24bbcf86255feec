#!/usr/bin/env bash
# Reports the functional coverage of the top-level runs. For each build folder given (the
# runs of one configuration, $(BUILD)/test/top_<cfg>), the runs' coverage data files are
# merged with verilator_coverage (--write) and every covergroup item (coverpoint or cross) is
# printed with its bins hit, its bins, and the bins not hit. Verilator's get_coverage() returns
# 0, so the figures come from the data files only.
# Usage: dv/tb/top/cov_report.sh DIR...
# Fails when a folder has no data file or a data line cannot be read.
set -euo pipefail
[ $# -gt 0 ] || { echo "usage: $0 DIR..." >&2; exit 2; }
for d in "$@"; do
  shopt -s nullglob
  files=()
  for f in "$d"/*.dat; do
    [ "$(basename "$f")" = merged_coverage.dat ] || files+=("$f")
  done
  shopt -u nullglob
  if [ ${#files[@]} -eq 0 ]; then
    echo "cov_report: no coverage data file in $d" >&2
    exit 1
  fi
  verilator_coverage --write "$d/merged_coverage.dat" "${files[@]}"
  runs=$(for f in "${files[@]}"; do basename "$f" .dat; done | tr '\n' ' ')
  echo "coverage of $d (${#files[@]} runs: $runs)"
  # A data line is: C '<key SOH-STX-separated fields>' <count>; the field h holds
  # <covergroup>.<item>.<bin>.
  awk -F"'" '
    /^#/ { next }
    /^C / {
      n = split($2, kv, "\001"); h = ""; page = ""
      for (i = 1; i <= n; i++) {
        split(kv[i], p, "\002")
        if (p[1] == "h") h = p[2]
        if (p[1] == "page") page = p[2]
      }
      cnt = $3 + 0
      if (page !~ /^v_covergroup/ || h == "") next
      sub(/^__vlAnonCG_/, "", h)
      # A bin may appear more than once (data files of builds with other source lines).
      if (!(h in count)) {
        k = h; sub(/\.[^.]*$/, "", k)
        if (!(k in total)) order[++nk] = k
        total[k]++
        item[h] = k
        seq[++nh] = h
      }
      count[h] += cnt
      next
    }
    { print "cov_report: line not understood: " $0 > "/dev/stderr"; bad = 1 }
    END {
      if (nk == 0) { print "cov_report: no covergroup bins found" > "/dev/stderr"; exit 1 }
      for (j = 1; j <= nh; j++) {
        h = seq[j]
        k = item[h]
        if (count[h] > 0) hit[k]++
        else miss[k] = miss[k] " " substr(h, length(k) + 2)
      }
      for (i = 1; i <= nk; i++) {
        k = order[i]
        printf "  %-28s %4d / %4d bins hit", k, hit[k] + 0, total[k]
        if (miss[k] != "") printf "; not hit:%s", miss[k]
        printf "\n"
      }
      exit bad
    }' "$d/merged_coverage.dat"
done
