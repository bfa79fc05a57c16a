#!/usr/bin/env bash
# Runs the unit testbenches listed in dv/unit/*/unit.cfg under the simulator.
# The Verilator runs of the same benches are made by the coverage runner.
# Usage: run_units.sh OUT_DIR RESULT_FILE [UNIT...]
# Environment: SIM (simulator command), RTL_ROOT (default: rtl of this tree),
# ONLY_TEST (run one named test), UNIT_JOBS (tests of a unit at a time, 1 by
# default, every test when WH_JOB_POOL names a shared job pool).
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
out=${1:?out dir}
results=${2:?result file}
shift 2
units=("$@")
if [ ${#units[@]} -eq 0 ]; then
  for cfg in "$root"/dv/unit/*/unit.cfg; do
    units+=("$(basename "$(dirname "$cfg")")")
  done
fi
rtl_root=$(realpath -m "${RTL_ROOT:-$root/rtl}")
sim=${SIM:?SIM names the simulator command}
mkdir -p "$out"
: >> "$results"

slot=$root/dv/scripts/job_slot.sh
if [ -n "${WH_JOB_POOL:-}" ]; then
  jobs_per_unit=${UNIT_JOBS:-1000}
else
  jobs_per_unit=${UNIT_JOBS:-1}
fi

record() {
  echo "$1 $2" | tee -a "$results"
}

# SOURCES
# unit.cfg names RTL files as rtl/...; they are taken from RTL_ROOT so that
# mutants run against a copy.
make_filelist() {
  local list=$1 dest=$2 build=$3
  : > "$dest"
  [ "$build" = small ] && echo "+define+WH_BUILD_SMALL" >> "$dest"
  while read -r path; do
    case "$path" in
      ''|'#'*) ;;
      rtl/*) echo "$rtl_root/${path#rtl/}" >> "$dest" ;;
      +incdir+*) echo "+incdir+$root/${path#+incdir+}" >> "$dest" ;;
      +*|-*) echo "$path" >> "$dest" ;;
      *) echo "$root/$path" >> "$dest" ;;
    esac
  done < "$list"
}

# One test of the current unit under the simulator.
run_test() {
  local name=$1 build=$2 seed=$3 plusargs=$4
  local dir=$out/$unit/$name
  mkdir -p "$dir"
  make_filelist "$sources" "$dir/files.f" "$build"
  local known
  known=$(awk -v n="$name" '$1 == "known" && $2 == n { $1 = ""; $2 = ""; sub(/^ +/, ""); print }' "$cfg")

  local args=() p w
  for p in $plusargs; do args+=("$p"); done
  # Random initial state of the unit under test, where the config names it.
  local random_init=() template
  if [ -n "$dut" ] && [ -n "${SIM_RANDOM_TEMPLATE:-}" ]; then
    template=${SIM_RANDOM_TEMPLATE//SEED/$seed}
    for w in ${template//MODULE/$dut}; do random_init+=("$w"); done
  fi
  local seed_option=${SIM_SEED:?SIM_SEED gives the seed option with the word SEED}
  seed_option=${seed_option//SEED/$seed}
  (cd "$dir" && "$slot" timeout 900 $sim -f files.f --top "$top" $seed_option "${random_init[@]}" "${args[@]}" \
     > sim.log 2>&1 < /dev/null)
  local status=$?
  if [ $status -eq 0 ] && grep -qE "$pass_pattern" "$dir/sim.log" \
        && ! grep -qE "TEST FAILED|ERROR:|[Aa]ssertion failed" "$dir/sim.log"; then
    record pass "unit-$unit-$name"
  elif [ -n "$known" ]; then
    record known "unit-$unit-$name: $known"
  elif [ $status -eq 124 ]; then
    record fail "unit-$unit-$name: time-out"
  elif grep -qE ": error:|: Error:" "$dir/sim.log"; then
    tail -20 "$dir/sim.log"
    record fail "unit-$unit-$name: build error"
  else
    tail -20 "$dir/sim.log"
    record fail "unit-$unit-$name"
  fi
}

for unit in "${units[@]}"; do
  cfg=$root/dv/unit/$unit/unit.cfg
  if [ ! -f "$cfg" ]; then
    record fail "unit-$unit: no unit.cfg"
    continue
  fi
  top=$(awk '$1 == "top" { print $2 }' "$cfg")
  pass_pattern=$(awk '$1 == "pass" { $1 = ""; sub(/^ +/, ""); print }' "$cfg")
  pass_pattern=${pass_pattern:-TEST PASSED}
  dut=$(awk '$1 == "dut" { print $2 }' "$cfg")
  sources=$root/dv/unit/$unit/$(awk '$1 == "sources" { print $2 }' "$cfg")
  while read -r kind name build seed plusargs; do
    [ "$kind" = test ] || continue
    [ -z "${ONLY_TEST:-}" ] || [ "$ONLY_TEST" = "$name" ] || continue
    while [ "$(jobs -rp | wc -l)" -ge "$jobs_per_unit" ]; do wait -n; done
    run_test "$name" "$build" "$seed" "$plusargs" &
  done < "$cfg"
done
wait
