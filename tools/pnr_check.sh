#!/bin/bash
set -uo pipefail

# ARGUMENTS
# UNIT BUILD_FOLDER [large|small]. A figure that is missing counts as a
# failure.

unit=$1
build=$2
size=${3:-large}
suffix=""
if [ "$size" = small ]; then
  suffix=-small
fi
name=pnr-$unit$suffix
signoff=$build/pnr/reports/asap7/$unit$suffix/base/wh_signoff.txt

field() {
  awk -v key="$1" '$1 == key { print $2 }' "$signoff" 2>/dev/null
}

reasons=()
if [ ! -s "$signoff" ]; then
  reasons+=("no routed result")
else
  unrouted=$(field unrouted_nets)
  drc=$(field drc_violations)
  setup=$(field setup_ws_slow_ps)
  hold=$(field hold_ws_fast_ps)
  [ "$unrouted" = 0 ] || reasons+=("unrouted nets ${unrouted:-?}")
  [ "$drc" = 0 ] || reasons+=("router violations ${drc:-?}")
  if [ -z "$setup" ] || awk -v s="$setup" 'BEGIN { exit !(s < 0) }'; then
    reasons+=("setup slack ${setup:-?} ps at the slow corner")
  fi
  if [ -z "$hold" ] || awk -v s="$hold" 'BEGIN { exit !(s < 0) }'; then
    reasons+=("hold slack ${hold:-?} ps at the fast corner")
  fi
  recovery=$(field recovery_ws_slow_ps)
  removal=$(field removal_ws_fast_ps)
  if [ -z "$recovery" ] || [ "$recovery" = none ] || awk -v s="$recovery" 'BEGIN { exit !(s < 0) }'; then
    reasons+=("recovery slack ${recovery:-?} ps at the slow corner")
  fi
  if [ -z "$removal" ] || [ "$removal" = none ] || awk -v s="$removal" 'BEGIN { exit !(s < 0) }'; then
    reasons+=("removal slack ${removal:-?} ps at the fast corner")
  fi

  status=0
  "$(dirname "$0")/pnr_eqcheck.sh" "$unit" "$build" "$size" > /dev/null 2>&1 || status=$?
  [ "$status" = 0 ] || reasons+=("equivalence exit $status")
fi

if [ ${#reasons[@]} -eq 0 ]; then
  echo "pass $name"
else
  joined=$(printf '%s, ' "${reasons[@]}")
  echo "fail $name (${joined%, })"
  exit 1
fi
