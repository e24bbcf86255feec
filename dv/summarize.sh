#!/usr/bin/env bash
# Summarizes the result files of `make test`. A missing result file (a build that failed)
# counts as a failure. A failing run listed in dv/known_failures.txt is reported as a known
# issue and does not fail the target; a listed run that passes is reported too.
set -u
known=$(dirname "$0")/known_failures.txt
pass=0; fail=0; kfail=0
for r in "$@"; do
  label=$(basename "$(dirname "$r")")/$(basename "$r" .result)
  if [ -f "$r" ]; then line=$(cat "$r"); else line="FAIL $label (not built or not run)"; fi
  name=$(echo "$line" | awk '{print $2}')
  [ -f "$r" ] || name=$label
  if [[ $line == PASS* ]]; then
    pass=$((pass + 1))
    if [ -f "$known" ] && grep -q -x -F "$name" <(sed 's/[[:space:]]*#.*//' "$known"); then
      echo "test: known issue now passes: $name"
    fi
  elif [ -f "$known" ] && grep -q -x -F "$name" <(sed 's/[[:space:]]*#.*//' "$known"); then
    kfail=$((kfail + 1)); echo "test: known issue, fails as listed: $line"
  else
    fail=$((fail + 1)); echo "test: $line"
  fi
done
echo "test: $kfail known failing runs (dv/known_failures.txt)"
echo "$pass passed, $fail failed"
[ $fail -eq 0 ] && [ $((pass + kfail)) -gt 0 ]
