#!/usr/bin/env bash
# runs make targets side by side and sums their 'N passed, N failed' lines
set -uo pipefail
mkdir -p build/ci
log=build/ci.log
: > "$log"

# each target gets its own log; verilator builds and test runs share the cores
export CI_PARALLEL=${CI_PARALLEL:-3}
export JOBS=${JOBS:-$(( $(nproc) / 2 > 0 ? $(nproc) / 2 : 1 ))}

run_target() {
  local target=$1
  local start=$SECONDS
  if make --no-print-directory "$target" >"build/ci/$target.log" 2>&1; then
    echo "ok $target $((SECONDS - start))" >"build/ci/$target.status"
  else
    echo "failed $target $((SECONDS - start))" >"build/ci/$target.status"
  fi
}
export -f run_target

# targets before -- run side by side, the ones after it in turn once those have ended
parallel=()
after=()
seen_separator=0
for target in "$@"; do
  if [[ $target == -- ]]; then
    seen_separator=1
  elif [[ $seen_separator == 1 ]]; then
    after+=("$target")
  else
    parallel+=("$target")
  fi
done

rm -f build/ci/*.status
printf '%s\n' "${parallel[@]}" | xargs -P "$CI_PARALLEL" -I{} bash -c 'run_target {}'
for target in "${after[@]}"; do
  run_target "$target"
done
set -- "${parallel[@]}" "${after[@]}"

steps_failed=0
for target in "$@"; do
  status="failed $target 0"
  [[ -f build/ci/$target.status ]] && status=$(cat "build/ci/$target.status")
  read -r verdict _ seconds <<<"$status"
  [[ $verdict == ok ]] || steps_failed=$((steps_failed + 1))
  {
    echo "== make $target"
    cat "build/ci/$target.log" 2>/dev/null
    echo "make $target: $verdict after $seconds s"
  } | tee -a "$log"
done

counts=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log")
passed=$(echo "$counts" | awk '{s += $1} END {print s + 0}')
failed=$(echo "$counts" | awk '{s += $3} END {print s + 0}')
echo "make steps failed: $steps_failed"
echo "$passed passed, $((failed + steps_failed)) failed"
[ "$steps_failed" -eq 0 ] && [ "$failed" -eq 0 ]
