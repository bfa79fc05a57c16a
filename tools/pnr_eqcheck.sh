#!/bin/bash
set -euo pipefail

# ARGUMENTS
# UNIT BUILD_FOLDER [large|small]. The stages come from BUILD_FOLDER/synth,
# the routed netlist from BUILD_FOLDER/pnr, and the check works in
# BUILD_FOLDER/eq/UNIT.

unit=$1
build=$2
size=${3:-large}
wall=${EQ_WALL_S:-1800}
threads=${EQ_THREADS:-4}

suffix=""
params=()
if [ "$size" = small ]; then
  suffix=-small
  params=(-G CFG=wh_pkg::WH_CFG_BUILD)
fi
root=$(pwd -P)
build=$(cd "$build" && pwd -P)
stages=$build/synth/$unit$suffix/stages
routed=$build/pnr/results/asap7/$unit$suffix/base/6_final.v
work=$build/eq/$unit$suffix
files=$root/rtl/wh_ifu_$size.f

for path in "$stages/ladder.txt" "$routed" "$files"; do
  if [ ! -e "$path" ]; then
    echo "pnr_eqcheck: $path is missing" >&2
    exit 5
  fi
done

# LIBRARIES
# The slow corner of both thresholds, and every macro at its pins.
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=()
for vt in RVT LVT; do
  for group in SEQ_${vt}_SS_nldm_220123.lib INVBUF_${vt}_SS_nldm_220122.lib.gz \
    SIMPLE_${vt}_SS_nldm_211120.lib.gz AO_${vt}_SS_nldm_211120.lib.gz \
    OA_${vt}_SS_nldm_211120.lib.gz; do
    libs+=("$lib_dir/asap7sc7p5t_$group")
  done
done
for path in "$lib_dir"/fakeram*.lib "$lib_dir"/fakeregfile*.lib; do
  libs+=("$path")
done

# INPUTS
# eqcheck refuses inputs in its own folder and paths through links, so the
# inputs are copied one folder below the real working folder.
rm -rf "$work"
mkdir -p "$work/in"
cp "$routed" "$work/in/net.v"
cp -r "$stages" "$work/in/st"

lib_args=()
for path in "${libs[@]}"; do
  lib_args+=(--lib "$path")
done
gatesyn ref --top "$unit" "${params[@]}" "${lib_args[@]}" --ignore-assertions \
  -D WH_ASAP7_MACROS -F "$files" \
  --findings "$work/in/findings.txt" -o "$work/in/ref.v" > "$work/ref.log" 2>&1

# JOB
lib_list=$(printf "'%s', " "${libs[@]}")
write_job() {
  cat > "$work/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/st']
threads: $threads
budget_wall_s: $wall
report_json: 'report.json'
log_file: 'eqcheck.log'
EOF
}

# An x of the reference (a read past the end of an array, a default arm, an
# undriven bit) may take any value in the netlist only where the findings of
# the reference name one. Elsewhere the netlist must agree whatever an x
# holds.
golden_x=free
if grep -q -E '^(x|undriven|full_case|parallel_case) ' "$work/in/findings.txt"; then
  golden_x=dont_care
fi
write_job

cd "$work"
status=0
eqcheck --config job.yaml > run.log 2>&1 || status=$?
grep -i 'verdict' run.log | tail -1
echo "eqcheck exit $status, golden_x $golden_x" > status.txt
exit $status
