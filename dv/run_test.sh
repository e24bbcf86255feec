#!/usr/bin/env bash
# Runs one simulation of a testbench and writes <dir>/<run>.result (PASS or FAIL and why).
# A run passes only when the simulator exits 0, prints "TEST PASSED" and prints no error.
# Usage: run_test.sh DIR BINARY RUN LABEL [PLUSARGS...]
# A wall-clock limit (ITA_TEST_TIMEOUT seconds, 3,600 by default: the longest Edge-switch
# runs, capture and dwrr, take over ten minutes and on a loaded machine past half an hour)
# ends a run that hangs; the run then fails. Each testbench also has its own cycle watchdog.
set -u
dir=$1; bin=$2; run=$3; label=$4; shift 4
log=$dir/$run.log
timeout "${ITA_TEST_TIMEOUT:-3600}" "$dir/$bin" +verilator+rand+reset+2 "$@" >"$log" 2>&1
rc=$?
verdict=PASS; why=""
if [ $rc -ne 0 ]; then verdict=FAIL; why="exit code $rc"; fi
if ! grep -q "TEST PASSED" "$log"; then verdict=FAIL; why="$why no TEST PASSED line"; fi
if grep -q -E "%Error|%Fatal|TEST FAILED|Assertion failed" "$log"; then
  verdict=FAIL; why="$why error in log"
fi
echo "$verdict $label ${why}" >"$dir/$run.result"
echo "test: $verdict $label ${why:+($why)}"
