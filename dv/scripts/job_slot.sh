#!/usr/bin/env bash
# Runs one command in a slot of the shared job pool named by WH_JOB_POOL, a
# named pipe that holds one byte for every free slot. Without a pool the
# command runs at once. Only leaf commands take a slot, never a script that
# starts others, to avoid a deadlock.
set -u
[ -n "${WH_JOB_POOL:-}" ] && [ -p "$WH_JOB_POOL" ] || exec "$@"

exec {pool}<>"$WH_JOB_POOL"
read -r -n 1 -u "$pool" token
release() {
  [ -z "$token" ] || printf '%s' "$token" >&"$pool"
  token=""
}
trap 'release; exit 143' TERM
trap 'release; exit 130' INT
"$@"
status=$?
release
exit $status
