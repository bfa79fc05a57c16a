#!/usr/bin/env bash
# Runs the unit testbenches listed in dv/unit/*/unit.cfg under the simulator,
# and builds and runs each once under Verilator.
# Usage: run_units.sh OUT_DIR RESULT_FILE [UNIT...]
# Environment: SIM (simulator command), RTL_ROOT (default: rtl of this tree),
# ONLY_TEST (run one named test), NO_VERILATOR=1 (skip the Verilator runs,
# reported as skipped).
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
  # Make settings for the C++ build of a bench, such as a lower optimization
  # level for a bench whose test tasks inline into one very large coroutine.
  make_flags=$(awk '$1 == "verilator_make" { $1 = ""; sub(/^ +/, ""); print }' "$cfg")
  make_option=()
  [ -z "$make_flags" ] || make_option=(-MAKEFLAGS "$make_flags")
  built_verilator=""
  while read -r kind name build seed plusargs; do
    [ "$kind" = test ] || continue
    [ -z "${ONLY_TEST:-}" ] || [ "$ONLY_TEST" = "$name" ] || continue
    dir=$out/$unit/$name
    mkdir -p "$dir"
    make_filelist "$sources" "$dir/files.f" "$build"
    known=$(awk -v n="$name" '$1 == "known" && $2 == n { $1 = ""; $2 = ""; sub(/^ +/, ""); print }' "$cfg")

    # SIMULATOR
    args=()
    for p in $plusargs; do args+=("$p"); done
    # Random initial state of the unit under test, where the config names it.
    random_init=()
    if [ -n "$dut" ] && [ -n "${SIM_RANDOM_TEMPLATE:-}" ]; then
      template=${SIM_RANDOM_TEMPLATE//SEED/$seed}
      for w in ${template//MODULE/$dut}; do random_init+=("$w"); done
    fi
    seed_option=${SIM_SEED:?SIM_SEED gives the seed option with the word SEED}
    seed_option=${seed_option//SEED/$seed}
    (cd "$dir" && timeout 900 $sim -f files.f --top "$top" $seed_option "${random_init[@]}" "${args[@]}" > sim.log 2>&1)
    status=$?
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

    # VERILATOR, once per unit and build
    [ "${NO_VERILATOR:-0}" = 1 ] && continue
    case " $built_verilator " in *" $build "*) continue ;; esac
    built_verilator="$built_verilator $build"
    vdir=$out/$unit/verilator-$build
    mkdir -p "$vdir"
    make_filelist "$sources" "$vdir/files.f" "$build"
    if (cd "$vdir" && timeout 900 verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
          --top-module "$top" -f files.f -o sim_bin -Mdir obj -j 4 "${make_option[@]}" > build.log 2>&1 \
          && timeout 900 ./obj/sim_bin +verilator+seed+"$seed" +verilator+rand+reset+2 "${args[@]}" > run.log 2>&1) \
          && grep -qE "$pass_pattern" "$vdir/run.log"; then
      record pass "unit-$unit-verilator-$build"
    elif [ -n "$known" ]; then
      record known "unit-$unit-verilator-$build: $known"
    else
      tail -20 "$vdir/build.log" "$vdir/run.log" 2>/dev/null
      record fail "unit-$unit-verilator-$build"
    fi
  done < "$cfg"
done
