#!/usr/bin/env bash
# Equivalence proof of one deliberate test bug: runs dv/mutants/equiv/<id>.sby (SymbiYosys),
# every task of it, in WORK, where gold/ is the project as written and gate.sv is the mutated
# copy of the row's file with its module renamed <module>_gate, so that the proof's miter
# (dv/mutants/equiv/ita_mut_<id>_miter.sv) instantiates both. Passes only when every task
# ends PASS (a failed, undecided or timed-out task fails).
# Usage: dv/mutants/equiv.sh MUTATED_COPY ID WORK
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
gate=$(cd "$1" && pwd); id=$2; work=$3
sby_file=$root/dv/mutants/equiv/$id.sby
[ -f "$sby_file" ] || { echo "equiv: $sby_file missing"; exit 1; }
for tool in sby yosys yosys-abc; do
  command -v "$tool" >/dev/null 2>&1 || { echo "equiv: required tool not found: $tool"; exit 1; }
done
file=$(awk -F'\t' -v id="$id" '$1 == id { print $3 }' "$root/dv/mutants/mutants.tsv")
[ -n "$file" ] && [ -f "$gate/$file" ] || { echo "equiv: no mutated file for $id"; exit 1; }
mod=$(sed -n 's/^module \([a-z0-9_]*\).*/\1/p' "$gate/$file")
[ "$(echo "$mod" | wc -w)" = 1 ] || { echo "equiv: not one module in $file"; exit 1; }
rm -rf "$work"; mkdir -p "$work"
cp "$root"/dv/mutants/equiv/* "$work/"
ln -s "$root" "$work/gold"
sed "s/^module $mod\b/module ${mod}_gate/; s/^endmodule : $mod\b/endmodule : ${mod}_gate/" \
  "$gate/$file" >"$work/gate.sv"
cmp -s "$root/$file" "$gate/$file" && { echo "equiv: $file is not mutated in $gate"; exit 1; }
tasks=$(cd "$work" && sby --dumptasks "$id.sby" 2>/dev/null)
[ -n "$tasks" ] || { echo "equiv: no task in $id.sby"; exit 1; }
st=0
for t in $tasks; do
  (cd "$work" && timeout "${ITA_EQUIV_TIMEOUT:-900}" sby -f -d "run_$t" "$id.sby" "$t") \
    >"$work/$t.log" 2>&1
  status=$(awk '{ print $1; exit }' "$work/run_$t/status" 2>/dev/null)
  echo "equiv: $id task $t: ${status:-no status} (log $work/$t.log)"
  [ "$status" = PASS ] || st=1
done
exit $st
