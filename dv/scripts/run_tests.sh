#!/usr/bin/env bash
# Runs the front-end tests of dv/tests/list.
# Usage: run_tests.sh OUT_DIR RESULT_FILE [run_tests.py options]
set -u
here=$(cd "$(dirname "$0")" && pwd)
out=${1:?out dir}
results=${2:?result file}
shift 2
mkdir -p "$out" "$(dirname "$results")"
exec python3 "$here/run_tests.py" --out "$out" --results "$results" "$@"
