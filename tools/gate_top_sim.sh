#!/bin/bash
set -euo pipefail
source "$(dirname "$0")/gate_models.sh"

# ARGUMENTS
# BUILD_FOLDER TEST [large|small]. Runs the front-end test TEST of
# dv/tests/list in poppy on the whole design's netlist from synthesis, with
# the platform's cell models and -nospecify, in place of the RTL.
# GATE_TIMEOUT sets the test's time limit in seconds.

build=$1
test=$2
size=${3:-large}
timeout=${GATE_TIMEOUT:-14400}
suffix=""
if [ "$size" = small ]; then
  suffix=-small
fi
root=$(pwd -P)
build=$(cd "$build" && pwd -P)
netlist=$build/synth/wh_ifu$suffix/wh_ifu.v
work=$build/gate-top/$test

if [ ! -s "$netlist" ]; then
  echo "gate_top_sim: $netlist is missing" >&2
  exit 5
fi
listed=$(awk -v name="$test" '$1 == name { print $3 }' "$root/dv/tests/list")
if [ "$listed" != "$size" ]; then
  echo "gate_top_sim: $test is not a test of the $size build in dv/tests/list" >&2
  exit 5
fi

# FILES
rm -rf "$work"
mkdir -p "$work"
gate_models "$netlist" "$root" > "$work/models.f" || exit 5
{
  echo "$root/rtl/wh_pkg.sv"
  cat "$work/models.f"
  echo "$netlist"
} > "$work/netlist.f"

# RUN
# The front-end runner builds the bench with WH_GATE_LEVEL around this list
# and judges the log as for an RTL run.
SIM="poppy sim -nospecify --timescale 1ns/1ps" SIM_SEED="--seed SEED" \
  python3 "$root/dv/scripts/run_tests.py" --out "$work" --cases "$build/cases" \
  --only "$test" --simulators sim --jobs 1 --timeout "$timeout" \
  --gate-files "$work/netlist.f"
