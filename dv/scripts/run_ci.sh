#!/usr/bin/env bash
# Runs the stages of make ci side by side on one job pool of JOBS slots and
# writes each stage's wall time and processor time into RESULTS/stages.tsv.
# Usage: run_ci.sh OUT_DIR RESULTS_DIR JOBS
set -u
out=$(realpath -m "${1:?out dir}")
results=$(realpath -m "${2:?results dir}")
jobs=${3:?jobs}
make_command=${MAKE:-make}
logs=$out/ci
mkdir -p "$logs" "$results"
rm -f "$logs"/*.log "$logs"/*.time

# JOB POOL
# One byte in the pipe for every free slot. This script holds the pipe open
# for the whole run, so that the bytes outlive any one user.
export WH_JOB_POOL=$logs/job_pool
rm -f "$WH_JOB_POOL"
mkfifo "$WH_JOB_POOL"
exec {pool}<>"$WH_JOB_POOL"
printf '%*s' "$jobs" '' | tr ' ' '+' >&"$pool"

# The processor time is the user and system time of the stage and every
# process it waited for.
stage() {
  local name=$1 start status
  shift
  start=$(date +%s)
  (
    "$make_command" --no-print-directory OUT="$out" RESULTS="$results" JOBS="$jobs" "$@" \
      > "$logs/$name.log" 2>&1
    status=$?
    times > "$logs/$name.cpu"
    exit $status
  )
  status=$?
  echo "$(( $(date +%s) - start ))" > "$logs/$name.time"
  echo "stage $name done in $(cat "$logs/$name.time") s (exit $status)"
  check_stage "$name"
}

# A stage that ended on a signal, or left no result, fails, since some of its
# checks did not run.
declare -A result_files=(
  [lint]=lint.txt [elab]=elab.txt [unit]='unit-*.txt' [top]=top.txt
  [verilator]=verilator.txt [formal]=formal.txt [mutants]=mutants.txt
  [coverage]=coverage.txt
)
check_stage() {
  local name=$1 found=""
  if grep -qE '\*\*\* \[[^]]*\] (Terminated|Killed|Interrupt|Hangup|Segmentation fault)' \
        "$logs/$name.log"; then
    echo "fail stage-$name: ended by a signal, see $logs/$name.log" | tee -a "$results/stages.txt"
  fi
  for file in "$results"/${result_files[$name]}; do
    [ -s "$file" ] && found=yes
  done
  [ -n "$found" ] || echo "fail stage-$name: no result" | tee -a "$results/stages.txt"
}

# The children's line of the shell's times, such as "21m4.500s 0m40.100s".
cpu_seconds() {
  awk '{
    for (i = 1; i <= 2; i++) {
      if (!match($i, /^[0-9]+m[0-9.]+s$/)) { printf "-"; exit }
      split($i, part, "m")
      sum += part[1] * 60 + substr(part[2], 1, length(part[2]) - 1)
    }
    printf "%.0f", sum
  }
  END { if (NR == 0) printf "-" }' <(tail -1 "$logs/$1.cpu" 2>/dev/null) || printf -- -
}

# STAGES
# Coverage merges the data of the Verilator runs, so it follows them. Every
# other stage is independent of the rest.
start=$(date +%s)
{ stage verilator verilator; stage coverage coverage-report; } &
stage top top &
stage formal formal &
stage mutants mutants &
stage unit unit &
stage lint lint &
stage elab elab &
wait
total=$(( $(date +%s) - start ))

# LOGS AND TIMES
order=(lint elab unit top verilator formal mutants coverage)
for name in "${order[@]}"; do
  echo "=== $name"
  cat "$logs/$name.log" 2>/dev/null
done
{
  cpu_total=0
  for name in "${order[@]}"; do
    cpu=$(cpu_seconds "$name")
    [ "$cpu" = - ] || cpu_total=$((cpu_total + cpu))
    printf '%s\t%s\t%s\n' "$name" "$(cat "$logs/$name.time" 2>/dev/null || echo -)" "$cpu"
  done
  printf 'total\t%s\t%s\n' "$total" "$cpu_total"
} > "$results/stages.tsv"
exec {pool}>&-
rm -f "$WH_JOB_POOL"
