#!/usr/bin/env bash
# Applies each mutant of the table to a copy of rtl/ and runs the test named in
# its row (unit-UNIT:TEST). A mutant is killed when that test fails; a build
# error or a wall-clock time-out is no kill. Mutants run side by side.
# Usage: run_mutants.sh OUT_DIR RESULT_FILE
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
out=$(realpath -m "${1:?out dir}")
results=${2:?result file}
table=$root/dv/mutants/mutants.tsv
waivers=$root/dv/mutants/waivers.tsv
mkdir -p "$out"
: >> "$results"

run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local dir=$out/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$root/rtl" "$dir/rtl"
  local target=$dir/$file
  local current
  current=$(sed -n "${line}p" "$target")
  if [ "$current" != "$old" ]; then
    echo "fail mutant-$id: line $file:$line no longer holds the drawn text"
    return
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
  local unit_name=${test%%:*}
  unit_name=${unit_name#unit-}
  local test_name=${test#*:}
  RTL_ROOT=$dir/rtl NO_VERILATOR=1 ONLY_TEST=$test_name \
    "$root/dv/scripts/run_units.sh" "$dir/run" "$dir/result.txt" "$unit_name" > "$dir/run.log" 2>&1
  if ! grep -q . "$dir/result.txt" 2>/dev/null; then
    echo "fail mutant-$id: test $test did not run"
  elif grep -q '^fail .*build error' "$dir/result.txt"; then
    echo "fail mutant-$id does not build; its row leaves the table"
  elif grep -q '^fail .*time-out' "$dir/result.txt"; then
    echo "fail mutant-$id ran out of wall-clock time, which is no kill"
  elif grep -q '^fail ' "$dir/result.txt"; then
    echo "pass mutant-$id killed by $test"
  elif grep -q "^$id	" "$waivers" 2>/dev/null; then
    echo "known mutant-$id survived, waived: $(grep "^$id	" "$waivers" | cut -f2)"
  else
    echo "fail mutant-$id survived $test"
  fi
}

jobs=${MUTANT_JOBS:-$(nproc)}
while IFS=$'\t' read -r id unit file line class operator old new test; do
  while [ "$(jobs -r | wc -l)" -ge "$jobs" ]; do sleep 1; done
  run_one "$id" "$unit" "$file" "$line" "$old" "$new" "$test" > "$out/$id.result" &
done < <(tail -n +2 "$table")
wait
cat "$out"/M*.result | tee -a "$results"
