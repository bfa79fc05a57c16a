#!/bin/bash
set -euo pipefail
source "$(dirname "$0")/gate_models.sh"

# ARGUMENTS
# UNIT TESTBENCH TOP BUILD_FOLDER [large|small]. GATE_NETLIST=synth takes the
# netlist of synthesis in place of the routed one, GATE_JOBS sets Verilator's
# build jobs, and GATE_VERILATOR=no leaves out the Verilator run.

unit=$1
bench=$2
top=$3
build=$4
size=${5:-large}
source=${GATE_NETLIST:-routed}
jobs=${GATE_JOBS:-2}
with_verilator=${GATE_VERILATOR:-yes}
suffix=""
defines=()
if [ "$size" = small ]; then
  suffix=-small
  defines=(+define+WH_BUILD_SMALL)
fi
root=$(pwd -P)
build=$(cd "$build" && pwd -P)
if [ "$source" = synth ]; then
  netlist=$build/synth/$unit$suffix/$unit.v
  work=$build/gate/$unit$suffix-synth
else
  netlist=$build/pnr/results/asap7/$unit$suffix/base/6_final.v
  work=$build/gate/$unit$suffix
fi

if [ ! -s "$netlist" ]; then
  echo "pnr_gate_sim: $netlist is missing" >&2
  exit 5
fi

# RUN
rm -rf "$work"
mkdir -p "$work"
cp "$netlist" "$work/$unit.v"
gate_models "$netlist" "$root" > "$work/models.f" || exit 5
{
  for define in "${defines[@]}"; do
    echo "$define"
  done
  echo "+incdir+$root/syn/gate"
  echo "$root/rtl/wh_pkg.sv"
  cat "$work/models.f"
  echo "$work/$unit.v"
} > "$work/files.f"

# poppy runs from X. Verilator runs the same bench from a random start state,
# which checks that it builds there too.
status=0
poppy sim -nospecify --timescale 1ns/1ps -f "$work/files.f" "$root/$bench" --top "$top" --seed 1 \
  > "$work/sim.log" 2>&1 || status=$?
grep -E 'PASS|FAIL|rror' "$work/sim.log" | tail -3

vl_status=0
if [ "$with_verilator" = no ]; then
  echo "Verilator run left out (GATE_VERILATOR=no)"
else
  verilator --binary --timing -j "$jobs" -Wno-fatal -Wno-lint -Wno-style --x-initial unique \
    --x-assign unique --top-module "$top" -Mdir "$work/verilator" -f "$work/files.f" \
    "$root/$bench" > "$work/verilator_build.log" 2>&1 &&
    "$work/verilator/V$top" +verilator+rand+reset+2 +verilator+seed+1 \
      > "$work/verilator.log" 2>&1 || vl_status=$?
  grep -E 'PASS|FAIL|rror' "$work/verilator.log" | tail -3
fi

if [ "$status" != 0 ] || [ "$vl_status" != 0 ]; then
  exit 1
fi
