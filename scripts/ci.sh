#!/usr/bin/env bash
# runs make targets in turn and sums their 'N passed, N failed' lines
set -uo pipefail
mkdir -p build
log=build/ci.log
: > "$log"
steps_failed=0
for target in "$@"; do
  echo "== make $target" | tee -a "$log"
  if ! make --no-print-directory "$target" 2>&1 | tee -a "$log"; then
    echo "make $target failed" | tee -a "$log"
    steps_failed=$((steps_failed + 1))
  fi
done
counts=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log")
passed=$(echo "$counts" | awk '{s += $1} END {print s + 0}')
failed=$(echo "$counts" | awk '{s += $3} END {print s + 0}')
echo "make steps failed: $steps_failed"
echo "$passed passed, $((failed + steps_failed)) failed"
[ "$steps_failed" -eq 0 ] && [ "$failed" -eq 0 ]
