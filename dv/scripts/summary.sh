#!/usr/bin/env bash
# Counts the result lines that every check writes ("pass NAME", "fail NAME",
# "known NAME: reason") and ends with the closing count line.
set -u
dir=${1:?results folder}
shopt -s nullglob
files=("$dir"/*.txt)
if [ ${#files[@]} -eq 0 ]; then
  echo "no results in $dir"
  echo "0 passed, 1 failed"
  exit 1
fi

passed=$(cat "${files[@]}" | grep -c '^pass ' || true)
failed=$(cat "${files[@]}" | grep -c '^fail ' || true)
known=$(cat "${files[@]}" | grep -c '^known ' || true)

if [ "$known" -gt 0 ]; then
  echo "Known issues, failing as listed in the README:"
  grep -h '^known ' "${files[@]}" | sed 's/^known /  /'
fi
if [ "$failed" -gt 0 ]; then
  echo "Unexpected failures:"
  grep -h '^fail ' "${files[@]}" | sed 's/^fail /  /'
fi
if [ -f "$dir/stages.tsv" ]; then
  echo "Time of each stage in seconds, wall and processor:"
  awk -F '\t' '{ printf "  %-10s %6s %7s\n", $1, $2, $3 }' "$dir/stages.tsv"
fi
if [ "$passed" -eq 0 ]; then
  echo "no check passed"
  failed=$((failed + 1))
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
