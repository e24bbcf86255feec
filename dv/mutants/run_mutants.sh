#!/usr/bin/env bash
# Runs the deliberate test bugs (mutants) of dv/mutants/mutants.tsv: each one-line fault is
# applied to a copy of the project under BUILD/mutants/<id> (never to the work tree), and the
# test run named in its row is built and run on that copy. A mutant is killed when that run
# fails by its own checks (an error line, a missing TEST PASSED line or the testbench's cycle
# watchdog). These are not kills and fail the target: the old text not found exactly once in
# its file, a copy that does not build, a wall-clock time-out (exit code 124), a test whose
# run on the unmutated design did not pass in BUILD (make test first) or is a known failure.
# A surviving mutant fails the target unless its id is waived in dv/mutants/waivers.txt (at
# most two, each with a reason).
# Usage: dv/mutants/run_mutants.sh BUILD [JOBS] [ID...]
#        dv/mutants/run_mutants.sh --one BUILD ID   (one mutant; used by the line above)
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
self=$root/dv/mutants/run_mutants.sh
table=$root/dv/mutants/mutants.tsv
waivers=$root/dv/mutants/waivers.txt
known=$root/dv/known_failures.txt

abs() { case $1 in /*) echo "$1" ;; *) echo "$root/$1" ;; esac; }

# One mutant: writes BUILD/mutants/<id>.result with KILLED, SURVIVED or ERROR and why.
if [ "${1:-}" = --one ]; then
  build=$(abs "$2"); id=$3; out=$build/mutants
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  file=$(cut -f3 <<<"$row"); old=$(cut -f4 <<<"$row"); new=$(cut -f5 <<<"$row")
  label=$(cut -f6 <<<"$row"); ctx=$(cut -f7 <<<"$row")
  tb=${label%%/*}; cfg=${label#*/}; cfg=${cfg%%/*}; run=${label##*/}
  res=$out/$id.result; dir=$out/$id
  base=$build/test/${tb}_${cfg}/$run.result
  if [ -z "$row" ]; then echo "ERROR $id: no such row in $table" >"$res"; exit 0; fi
  if ! grep -q "^PASS" "$base" 2>/dev/null; then
    echo "ERROR $id $label: the run did not pass on the unmutated design ($base)" >"$res"
    exit 0
  fi
  if grep -q -x -F "$label" <(sed 's/[[:space:]]*#.*//' "$known"); then
    echo "ERROR $id $label: the run is a known failure" >"$res"; exit 0
  fi
  rm -rf "$dir"; mkdir -p "$dir/src"
  (cd "$root" && cp -r Makefile rtl dv lint sw tests "$dir/src/")
  if ! python3 "$root/dv/mutants/apply_mutant.py" "$dir/src/$file" "$old" "$new" "$ctx"; then
    echo "ERROR $id $label: old text not found exactly once in $file" >"$res"; exit 0
  fi
  make -C "$dir/src" --no-print-directory BUILD="$dir/build" JOBS=2 \
    "$dir/build/test/${tb}_${cfg}/$run.result" >"$dir/make.log" 2>&1
  r=$dir/build/test/${tb}_${cfg}/$run.result
  if [ ! -f "$r" ]; then
    echo "ERROR $id $label: the mutated copy did not build (see $dir/make.log)" >"$res"
  elif grep -q "exit code 124" "$r"; then
    echo "ERROR $id $label: wall-clock time-out, not a kill" >"$res"
  elif grep -q "^PASS" "$r"; then
    echo "SURVIVED $id $label" >"$res"
  else
    echo "KILLED $id $label: $(cut -d' ' -f3- "$r")" >"$res"
  fi
  rm -rf "$dir/build/test/${tb}_${cfg}/obj"
  exit 0
fi

build=$(abs "${1:-build}"); jobs=${2:-2}; shift $(( $# >= 2 ? 2 : $# ))
out=$build/mutants
mkdir -p "$out"
ids=("$@")
[ ${#ids[@]} -gt 0 ] || mapfile -t ids < <(awk -F'\t' '!/^#/ && NF >= 6 { print $1 }' "$table")
[ ${#ids[@]} -gt 0 ] || { echo "mutants: FAIL no mutant in $table"; exit 1; }
for id in "${ids[@]}"; do rm -f "$out/$id.result"; done
printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -I{} "$self" --one "$build" {}

killed=0; surv=0; err=0; waived=0
for id in "${ids[@]}"; do
  line=$(cat "$out/$id.result" 2>/dev/null || echo "ERROR $id: no result")
  echo "mutants: $line"
  case $line in
    KILLED*) killed=$((killed + 1)) ;;
    SURVIVED*)
      if [ -f "$waivers" ] && grep -q "^$id[[:space:]]" "$waivers"; then
        waived=$((waived + 1))
      else
        surv=$((surv + 1))
      fi ;;
    *) err=$((err + 1)) ;;
  esac
done
nw=0; [ -f "$waivers" ] && nw=$(grep -c -v -e '^#' -e '^$' "$waivers")
echo "mutants: ${#ids[@]} run, $killed killed, $surv survived, $waived waived, $err not run"
[ "$nw" -le 2 ] || { echo "mutants: FAIL more than two waivers in $waivers"; exit 1; }
[ $surv -eq 0 ] && [ $err -eq 0 ]
