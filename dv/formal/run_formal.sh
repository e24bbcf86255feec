#!/usr/bin/env bash
# Runs every SymbiYosys proof of dv/formal (each task of each .sby file) and fails unless
# every one ends PASS: a failed, undecided (UNKNOWN), erroneous or timed-out task, a missing
# tool or a missing status file is a failure.
# Usage: dv/formal/run_formal.sh [BUILD]   (work folders under BUILD/formal, default build)
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
build=${1:-build}
case $build in /*) ;; *) build=$root/$build ;; esac
out=$build/formal
for tool in sby yosys yosys-abc yosys-smtbmc yices-smt2; do
  command -v "$tool" >/dev/null 2>&1 || { echo "formal: FAIL required tool not found: $tool"; exit 1; }
done
mkdir -p "$out"
# The tasks run side by side, up to ITA_FORMAL_JOBS at a time (default: the cores); the
# verdicts are read and printed in the order of the files and tasks once all have ended.
jobs=${ITA_FORMAL_JOBS:-$(nproc)}
labels=()
run_task() {
  local dir=$1 name=$2 arg=$3 work=$4 log=$5
  (cd "$dir" && timeout "${ITA_FORMAL_TIMEOUT:-900}" sby -f -d "$work" "$name.sby" $arg) \
    >"$log" 2>&1
}
for sby_file in "$root"/dv/formal/*/*.sby; do
  dir=$(dirname "$sby_file"); name=$(basename "$sby_file" .sby)
  tasks=$(cd "$dir" && sby --dumptasks "$name.sby" 2>/dev/null)
  [ -n "$tasks" ] || tasks=__none__
  for t in $tasks; do
    label=$name${t/#__none__/}; [ "$t" = __none__ ] || label=${name}_$t
    arg=$t; [ "$t" = __none__ ] && arg=""
    rm -rf "$out/$label"
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
    run_task "$dir" "$name" "$arg" "$out/$label" "$out/$label.log" &
    labels+=("$label")
  done
done
wait
pass=0; fail=0
for label in "${labels[@]}"; do
  status=$(awk '{print $1; exit}' "$out/$label/status" 2>/dev/null)
  if [ "$status" = PASS ]; then
    pass=$((pass + 1)); echo "formal: PASS $label"
  else
    fail=$((fail + 1)); echo "formal: FAIL $label (${status:-no status}, see $out/$label.log)"
  fi
done
echo "formal: $pass passed, $fail failed"
[ $fail -eq 0 ] && [ $pass -gt 0 ]
