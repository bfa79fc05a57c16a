#!/bin/bash
set -euo pipefail
top=$1
dir=$2
log=$dir/synth.log

field() {
  awk -v key="$1" '$1 == key { print $2 }' "$dir/results.txt"
}

estimate=$(grep -o 'FLOW-040\] .*' "$log" | sed -E 's/.*the clock of [0-9.]+ ps is //; s/, by an estimate.*//')
relaxed=no
if grep -q 'FLOW-042' "$log"; then
  relaxed="yes (FLOW-042: a path out of reach relaxed the whole clock)"
fi

{
  echo "top              $top"
  echo "cells            $(field cells)"
  echo "registers        $(field registers)"
  echo "area_um2         $(field area)"
  echo "estimate         $estimate"
  echo "clock_relaxed    $relaxed"
  echo "setup_wns_slow   $(awk '/worst slack max/ { print $4 }' "$dir/sta_summary.txt")"
  echo "setup_tns_slow   $(awk '/tns max/ { print $3 }' "$dir/sta_summary.txt")"
  echo "hold_wns_fast    $(awk '/worst slack min/ { print $4 }' "$dir/sta_summary.txt")"
  echo "hold_tns_fast    $(awk '/tns min/ { print $3 }' "$dir/sta_summary.txt")"
  # A netlist with kept modules lists each module and then the whole
  # hierarchy, so only the last list is counted.
  echo "macros           $(awk '/=== design hierarchy ===/ { n = 0 } /fake(ram|regfile)/ { n += $1 } END { print n + 0 }' "$dir/cells.txt")"
  echo "worst paths by class (slack ps, logic depth, start -> end):"
  sed 's/^/  /' "$dir/sta_classes.txt"
  echo "register arrays over 4096 bits:"
  awk '$2 != "" && $0 ~ / = [0-9]+ bits/ { for (i = 1; i <= NF; i++) if ($i == "bits,") { n = $(i - 1); if (n > 4096) print "  " $0 } }' "$dir/memories.txt"
} | tee "$dir/summary.txt"
