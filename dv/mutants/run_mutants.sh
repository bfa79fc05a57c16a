#!/usr/bin/env bash
# Applies each mutant of the table to a copy of rtl/ and runs the test named in
# its row. A mutant is killed when that test fails; a build error is no kill.
# Usage: run_mutants.sh OUT_DIR RESULT_FILE
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
out=${1:?out dir}
results=${2:?result file}
table=$root/dv/mutants/mutants.tsv
waivers=$root/dv/mutants/waivers.tsv
mkdir -p "$out"
: >> "$results"

tail -n +2 "$table" | while IFS=$'\t' read -r id unit file line class operator old new test; do
  dir=$out/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$root/rtl" "$dir/rtl"
  target=$dir/$file
  current=$(sed -n "${line}p" "$target")
  if [ "$current" != "$old" ]; then
    echo "fail mutant-$id: line $file:$line no longer holds the drawn text" | tee -a "$results"
    continue
  fi
  OLD="$old" NEW="$new" LINE="$line" python3 - "$target" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
index = int(os.environ["LINE"]) - 1
assert lines[index] == os.environ["OLD"]
lines[index] = os.environ["NEW"]
open(path, "w").write("\n".join(lines))
PY
  unit_name=${test#unit-}
  RTL_ROOT=$dir/rtl NO_VERILATOR=1 "$root/dv/scripts/run_units.sh" "$dir/run" "$dir/result.txt" "$unit_name" \
    > "$dir/run.log" 2>&1
  if grep -q '^fail .*build error' "$dir/result.txt"; then
    echo "fail mutant-$id does not build; its row leaves the table" | tee -a "$results"
  elif grep -q '^fail .*time-out' "$dir/result.txt"; then
    echo "fail mutant-$id ran out of wall-clock time, which is no kill" | tee -a "$results"
  elif grep -q '^fail ' "$dir/result.txt"; then
    echo "pass mutant-$id killed by $test" | tee -a "$results"
  elif grep -q "^$id	" "$waivers" 2>/dev/null; then
    echo "known mutant-$id survived, waived: $(grep "^$id	" "$waivers" | cut -f2)" | tee -a "$results"
  else
    echo "fail mutant-$id survived $test" | tee -a "$results"
  fi
done
