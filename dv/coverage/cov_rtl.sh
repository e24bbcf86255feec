#!/usr/bin/env bash
# Line and branch coverage of the RTL (files under rtl/) from Verilator's --coverage-line data
# of the test runs (make test COV=1). The data files of the runs given (one <run>.dat beside
# each <run>.result) are merged with verilator_coverage --write into OUT/merged.dat (and, for
# information, per configuration into OUT/merged_<cfg>.dat: the <cfg> of the run folder
# <tb>_<cfg>); a point counts as hit when any instance of its module in any run hit it. Lines
# are the source lines of the points (field S), a line hit when a point holding it was;
# branches are the if, else, case and conditional-operator (cond_then, cond_else) points.
# Prints one figure per unit (rtl/<unit>/) and one for the whole RTL, for all runs (the figures
# judged) and per configuration, and writes the points not hit to OUT/missed.txt.
# EXCLUSIONS lists, one a line, "<file>[:<first>[-<last>]] <reason>" or "rtl/<unit> <reason>"
# (a unit not measured); an entry without a reason is an error, one that matches no point of
# the runs given is printed as a note, and so is a file under rtl/ without any point.
# SHORTFALLS lists the known shortfalls, one a line: "<unit|all> <lines|branches> <figure>
# <reason>", the figure in % as last measured over every run of the CI. A figure below 90 % that
# is listed there is printed as a known issue and does not fail; one below the figure listed
# fails (the shortfall grew), and a listed one that now reaches 90 % is printed as a note.
# KNOWN is the list of known failing runs (dv/known_failures.txt): a run that ends on an error
# writes no data file, so a listed run whose result is FAIL and that has no data file is left
# out of the merge and printed as such; its data file is read when it has one.
# Usage: cov_rtl.sh OUT EXCLUSIONS SHORTFALLS KNOWN RESULT...
# Fails when a run's result or data file is missing (but for the known failures above) or
# older than its binary, a data file has no line coverage (a build without COV=1), a line of a
# data file, of the merged data, of EXCLUSIONS or of SHORTFALLS cannot be read, a unit has no
# points, or a figure is below the requirements' 90 % and not listed in SHORTFALLS.
set -euo pipefail
MIN=90
[ $# -ge 5 ] || { echo "usage: $0 OUT EXCLUSIONS SHORTFALLS KNOWN RESULT..." >&2; exit 2; }
out=$1; excl=$2; short=$3; known=$4; shift 4
if ! command -v verilator_coverage >/dev/null; then
  echo "cov_rtl: verilator_coverage not found" >&2; exit 1
fi
[ -f "$excl" ] || { echo "cov_rtl: exclusion file $excl missing" >&2; exit 1; }
[ -f "$short" ] || { echo "cov_rtl: shortfall file $short missing" >&2; exit 1; }
[ -f "$known" ] || { echo "cov_rtl: known failure file $known missing" >&2; exit 1; }
bad=0; dats=(); cfgs=" "; nkf=0
declare -A cdats
for r in "$@"; do
  d=${r%.result}.dat
  if [ ! -f "$r" ]; then echo "cov_rtl: run result $r missing" >&2; bad=1; continue; fi
  if [ ! -s "$d" ]; then
    label=$(awk '{ print $2; exit }' "$r")
    if grep -q "^FAIL" "$r" && grep -q -x -F "$label" <(sed 's/[[:space:]]*#.*//' "$known"); then
      echo "cov_rtl: known failure $label has no data file (the run ended on an error):" \
        "not in the merge"
      nkf=$((nkf + 1)); continue
    fi
    echo "cov_rtl: data file $d missing" >&2; bad=1; continue
  fi
  # A data file older than its binary is left from an earlier build.
  for b in "$(dirname "$r")"/V*; do
    if [ -f "$b" ] && [ ! "$d" -nt "$b" ]; then
      echo "cov_rtl: $d is older than $b" >&2; bad=1; continue 2
    fi
  done
  if ! grep -q -E $'\002v_(line|branch)/' "$d"; then
    echo "cov_rtl: $d has no line coverage (built without COV=1?)" >&2; bad=1; continue
  fi
  # verilator_coverage skips a line it does not know without a word: check the inputs here.
  if grep -q -v -a -E "^(# SystemC::Coverage-3|C '.*' [0-9]+)$" "$d"; then
    echo "cov_rtl: $d has a line that is not coverage data" >&2; bad=1; continue
  fi
  dats+=("$d")
  c=$(basename "$(dirname "$r")"); c=${c##*_}
  cdats[$c]+="$d "
  case $cfgs in *" $c "*) ;; *) cfgs="$cfgs$c " ;; esac
done
[ $bad -eq 0 ] || exit 1
[ ${#dats[@]} -gt 0 ] || { echo "cov_rtl: no data file to merge" >&2; exit 1; }
mkdir -p "$out"
verilator_coverage --write "$out/merged.dat" "${dats[@]}"
echo "cov_rtl: ${#dats[@]} data files merged into $out/merged.dat ($nkf known failures without data)"
units=$(find rtl -mindepth 1 -maxdepth 1 -type d -printf '%f\n' | sort | tr '\n' ' ')
rtlfiles=$(find rtl -name '*.sv' | sort | tr '\n' ' ')

# The figures of one merged file. $1: the merged data, $2: 1 when its figures are judged
# (all runs), $3: title, $4: the file for the points not hit.
figures() {
awk -v min=$MIN -v units="$units" -v rtlfiles="$rtlfiles" -v missed="$4" -v judge="$2" \
  -v title="$3" '
  function err(msg) { print "cov_rtl: " msg > "/dev/stderr"; bad = 1 }
  # rtl/x/../y/z.sv and dv/tb/top/../../../rtl/... to rtl/y/z.sv
  function norm(p,   n, a, s, i, k) {
    n = split(p, a, "/"); k = 0
    for (i = 1; i <= n; i++) {
      if (a[i] == "." || a[i] == "") continue
      if (a[i] == ".." && k > 0 && s[k] != "..") { k--; continue }
      s[++k] = a[i]
    }
    p = ""
    for (i = 1; i <= k; i++) p = p (i > 1 ? "/" : "") s[i]
    return p
  }
  function excluded(f, l,   i) {
    for (i = 1; i <= ne; i++)
      if ((ef[i] == f || index(f, ef[i] "/") == 1) && l >= elo[i] && l <= ehi[i]) {
        eused[i] = 1; return 1
      }
    return 0
  }
  # The shortfall list: <unit|all> <lines|branches> <figure> <reason>
  FILENAME == ARGV[2] {
    if ($0 ~ /^[ \t]*(#|$)/) next
    if ($0 !~ /^[a-z]+[ \t]+(lines|branches)[ \t]+[0-9]+(\.[0-9]+)?[ \t]+[^ \t]/) {
      err("shortfall not understood (unit lines|branches figure reason): " $0); next
    }
    k = $1 " " $2
    if (k in sfig) { err("shortfall listed twice: " $0); next }
    sfig[k] = $3 + 0; stext[k] = $0
    next
  }
  FILENAME == ARGV[1] {
    if ($0 ~ /^[ \t]*(#|$)/) next
    if ($0 !~ /^rtl\/[^ \t:]+(:[0-9]+(-[0-9]+)?)?[ \t]+[^ \t]/) {
      err("exclusion not understood (file[:first[-last]] reason): " $0); next
    }
    ne++; spec = $1; etext[ne] = $0
    if (split(spec, a, ":") == 2) {
      ef[ne] = a[1]; split(a[2], b, "-"); elo[ne] = b[1] + 0
      ehi[ne] = (b[2] == "" ? b[1] : b[2]) + 0
    } else { ef[ne] = spec; elo[ne] = 0; ehi[ne] = 1e9 }
    # A unit folder (rtl/<unit>): the unit is not measured, for the reason given.
    if (spec ~ /^rtl\/[^\/.]+\/?$/) {
      u = spec; sub(/^rtl\//, "", u); sub(/\/$/, "", u); eunit[u] = $0; ef[ne] = "rtl/" u
      eused[ne] = 1
    }
    next
  }
  /^# SystemC::Coverage-3$/ { next }
  !/^C \047[^\047]*\047 [0-9]+$/ { err("data line not understood: " $0); next }
  {
    key = $0; sub(/^C \047/, "", key); sub(/\047 [0-9]+$/, "", key)
    cnt = $NF + 0
    n = split(key, kv, "\001"); delete fld
    for (i = 1; i <= n; i++) {
      if (kv[i] == "") continue
      if (split(kv[i], p, "\002") != 2) { err("data field not understood: " $0); next }
      fld[p[1]] = p[2]
    }
    page = fld["page"]
    if (page ~ /^v_(covergroup|user|toggle|expr)\//) next
    if (page !~ /^v_(line|branch)\//) { err("coverage page not understood: " $0); next }
    if (!("f" in fld) || !("l" in fld) || !("o" in fld)) {
      err("point without f, l or o: " $0); next
    }
    f = norm(fld["f"])
    if (f !~ /^rtl\//) {
      if (f ~ /(^|\/)rtl\//) err("file path not understood: " fld["f"])
      next
    }
    split(f, fp, "/"); u = fp[2]; o = fld["o"]; l = fld["l"] + 0
    if (o !~ /^(block|if|else|elsif|case|cond_then|cond_else)$/) {
      err("point kind not understood: " o " in " $0); next
    }
    if (o != "block") {
      k = f ":" l ":" fld["n"] ":" o
      if (!(k in bhit)) { bunit[k] = u; bhit[k] = 0; bline[k] = l; bfile[k] = f }
      if (cnt > 0) bhit[k] = 1
    }
    {
      s = ("S" in fld) ? fld["S"] : fld["l"]
      m = split(s, rg, ",")
      for (i = 1; i <= m; i++) {
        if (rg[i] !~ /^[0-9]+(-[0-9]+)?$/) { err("line list not understood: " $0); next }
        split(rg[i], b, "-"); lo = b[1] + 0; hi = (b[2] == "" ? lo : b[2] + 0)
        for (ln = lo; ln <= hi; ln++) {
          k = f ":" ln
          if (!(k in lhit)) { lunit[k] = u; lhit[k] = 0; lline[k] = ln; lfile[k] = f }
          if (cnt > 0) lhit[k] = 1
        }
      }
    }
  }
  END {
    printf "" > missed
    for (k in lfile) seenf[lfile[k]] = 1
    for (k in bfile) seenf[bfile[k]] = 1
    for (k in lhit) {
      if (excluded(lfile[k], lline[k])) { lex[lunit[k]]++; continue }
      lt[lunit[k]]++; if (lhit[k]) lh[lunit[k]]++
      else print "line   " k > missed
    }
    for (k in bhit) {
      if (excluded(bfile[k], bline[k])) { bex[bunit[k]]++; continue }
      bt[bunit[k]]++; if (bhit[k]) bh[bunit[k]]++
      else print "branch " k > missed
    }
    close(missed)
    # An entry of the other configuration or of a testbench not selected matches nothing here.
    if (judge)
      for (i = 1; i <= ne; i++)
        if (!eused[i]) print "cov_rtl: note: exclusion matches no point of these runs: " etext[i]
    print "cov_rtl: " title
    printf "%-8s %16s %8s %16s %8s %9s\n", "unit", "lines hit", "%", "branches hit", "%", \
      "excluded"
    nu = split(units, ul, " ")
    for (i = 1; i <= nu + 1; i++) {
      if (i <= nu) {
        u = ul[i]; la = lh[u] + 0; lb = lt[u] + 0; ba = bh[u] + 0; bb = bt[u] + 0
        x = lex[u] + bex[u]; TLA += la; TLB += lb; TBA += ba; TBB += bb; TX += x
      } else { u = "all"; la = TLA; lb = TLB; ba = TBA; bb = TBB; x = TX }
      if (lb + bb == 0 && (u in eunit) && x == 0) {
        printf "%-8s not measured, excluded: %s\n", u, eunit[u]; continue
      }
      if (lb + bb == 0) {
        printf "%-8s no coverage points (not measured)\n", u; if (judge) fail = 1; continue
      }
      lp = lb ? 100 * la / lb : 100; bp = bb ? 100 * ba / bb : 100
      lbel = (la * 100 < min * lb); bbel = (ba * 100 < min * bb)
      tag = ""
      if (lbel) tag = tag "  lines below " min " %"
      if (bbel) tag = tag "  branches below " min " %"
      printf "%-8s %7d / %6d %7.1f%% %7d / %6d %7.1f%% %9d%s\n", u, la, lb, lp, ba, bb, bp, x, tag
      if (!judge) continue
      # Shortfalls against the list; figures compared to one decimal, as listed.
      for (kind = 1; kind <= 2; kind++) {
        kn = (kind == 1) ? "lines" : "branches"; pc = (kind == 1) ? lp : bp
        below = (kind == 1) ? lbel : bbel
        k = u " " kn; listed = (k in sfig); if (listed) sused[k] = 1
        fig = sprintf("%.1f", pc) + 0
        if (below && !listed) {
          sf[++ns] = sprintf("cov_rtl: %s %s %.1f %% below %d %%, not in the shortfall list", \
            u, kn, pc, min); fail = 1
        } else if (below && fig < sfig[k]) {
          sf[++ns] = sprintf("cov_rtl: %s %s %.1f %% below the %.1f %% of its shortfall entry", \
            u, kn, pc, sfig[k]); fail = 1
        } else if (below) {
          sf[++ns] = sprintf("cov_rtl: known shortfall, %s %s %.1f %% (listed %.1f %%): %s", \
            u, kn, pc, sfig[k], stext[k])
        } else if (listed) {
          sf[++ns] = sprintf("cov_rtl: note: shortfall entry met now (%.1f %%): %s", pc, stext[k])
        }
      }
    }
    for (i = 1; i <= ns; i++) print sf[i]
    if (judge) {
      for (k in sfig)
        if (!(k in sused)) print "cov_rtl: note: shortfall entry of a unit not measured: " stext[k]
      print "cov_rtl: points not hit listed in " missed
      nf = split(rtlfiles, rf, " ")
      for (i = 1; i <= nf; i++)
        if (!(rf[i] in seenf)) print "cov_rtl: note: no coverage point in " rf[i]
    }
    if (bad) exit 2
    exit fail ? 1 : 0
  }' "$excl" "$short" "$1"
}

for c in $cfgs; do
  # shellcheck disable=SC2086
  verilator_coverage --write "$out/merged_$c.dat" ${cdats[$c]}
  figures "$out/merged_$c.dat" 0 "configuration $c (information; not judged)" \
    "$out/missed_$c.txt" || { echo "cov_rtl: FAILED: data, exclusions or shortfalls not understood ($c)"; exit 2; }
done
figures "$out/merged.dat" 1 "all runs (judged against $MIN %)" "$out/missed.txt" \
  && st=0 || st=$?
case $st in
  0) echo "cov_rtl: PASS: every unit at or above $MIN % of its lines and branches," \
       "or a known shortfall" ;;
  1) echo "cov_rtl: FAILED: a figure below $MIN % not listed (or below its listed figure)," \
       "or a unit without points" ;;
  *) echo "cov_rtl: FAILED: data, exclusions or shortfalls not understood" ;;
esac
exit $st
