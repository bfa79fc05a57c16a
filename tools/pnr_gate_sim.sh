#!/bin/bash
set -euo pipefail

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
models=${TMPDIR:-/tmp}/wh_asap7_cell_models

if [ ! -s "$netlist" ]; then
  echo "pnr_gate_sim: $netlist is missing" >&2
  exit 5
fi

# CELL MODELS
# The platform models only the RVT cells. The LVT cells behave alike, so a
# renamed copy of the RVT models is made outside the repository at run time.
stdcell=$FLOW_HOME/platforms/asap7/verilog/stdcell
mkdir -p "$models"
model_files=()
for path in "$stdcell"/*RVT*.v "$stdcell/empty.v"; do
  model_files+=("$path")
done
for path in "$stdcell"/*RVT*.v; do
  name=$(basename "$path" | sed 's/RVT/LVT/')
  # Cells only: the primitives are shared with the RVT files.
  awk '/^primitive/ { skip = 1 } !skip { print } /^endprimitive/ { skip = 0 }' "$path" |
    sed 's/_ASAP7_75t_R\b/_ASAP7_75t_L/g' > "$models/$name"
  model_files+=("$models/$name")
done
sed 's/_ASAP7_75t_R\b/_ASAP7_75t_L/g' "$stdcell/empty.v" > "$models/empty_lvt.v"
model_files+=("$models/empty_lvt.v")

# RAM MACROS
# A netlist with macros takes the project's own models of them from syn/ram.
macro_files=()
for macro in $(grep -oE '^\s*fake(ram|regfile)[0-9a-z_]+' "$netlist" | tr -d ' ' | sort -u); do
  if [ ! -f "$root/syn/ram/$macro.sv" ]; then
    echo "pnr_gate_sim: no model of the macro $macro in syn/ram" >&2
    exit 5
  fi
  macro_files+=("$root/syn/ram/$macro.sv")
done
if [ ${#macro_files[@]} -gt 0 ]; then
  macro_files=("$root/syn/ram/wh_sram_1rw_model.sv" "$root/syn/ram/wh_sram_1r1w_model.sv"
    "${macro_files[@]}")
fi

# RUN
rm -rf "$work"
mkdir -p "$work"
cp "$netlist" "$work/$unit.v"
{
  for define in "${defines[@]}"; do
    echo "$define"
  done
  echo "+incdir+$root/syn/gate"
  echo "$root/rtl/wh_pkg.sv"
  for path in "${model_files[@]}"; do
    echo "-v $path"
  done
  for path in "${macro_files[@]}"; do
    echo "$path"
  done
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
