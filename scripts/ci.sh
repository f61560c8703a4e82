#!/usr/bin/env bash
# runs make targets side by side and sums their 'N passed, N failed' lines
set -uo pipefail
export BUILD=${BUILD:-build}
logs=$BUILD/ci
log=$BUILD/ci.log
mkdir -p "$logs"
: >"$log"

# every target starts at once and the kernel shares the cores. A target named
# with a leading + runs at a lower priority, so it takes the cores that the
# others leave idle and never slows a long test, build or proof of theirs.
cores=$(nproc)
export CI_PARALLEL=${CI_PARALLEL:-0}
export CI_NICE=${CI_NICE:-10}
export JOBS=${JOBS:-$(( cores / 4 > 2 ? cores / 4 : 2 ))}
export TOP_JOBS=${TOP_JOBS:-$(( cores / 2 > 2 ? cores / 2 : 2 ))}

# test-top and the mutants share the model cases
export CASES=${CASES:-$BUILD/cases}

# each mutant row side by side is given 3 GB for its build, so the rows are
# as many as the cores, but no more than the memory holds
memory=$(awk '/^MemTotal:/ { print int($2 / 3145728) }' /proc/meminfo)
workers=$(( memory < cores ? memory : cores ))
export MUTANT_WORKERS=${MUTANT_WORKERS:-$(( workers > 1 ? workers : 1 ))}

# status line: verdict, wall seconds and cpu seconds of the target and its children
run_target() {
  local target=${1#+}
  local niceness=0
  [[ $1 == +* ]] && niceness=$CI_NICE
  local start=$SECONDS verdict=ok jobs=$JOBS
  # the top-level tests and their model cases outlast every other suite, so they get half the cores
  [[ $target == test-top ]] && jobs=$TOP_JOBS
  JOBS=$jobs nice -n "$niceness" make --no-print-directory "$target" >"$logs/$target.log" 2>&1 || verdict=failed
  # times is a builtin and must not run in a subshell, which has no children
  local cpu
  times >"$logs/$target.times"
  cpu=$(tail -1 "$logs/$target.times" | awk '{ for (i = 1; i <= 2; i++) { split($i, t, /[ms]/); s += 60 * t[1] + t[2] } } END { printf "%.0f", s }')
  echo "$verdict $target $((SECONDS - start)) $cpu" >"$logs/$target.status"
}
export -f run_target
export logs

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

rm -f "$logs"/*.status
start=$SECONDS
printf '%s\n' "${parallel[@]}" | xargs -P "$CI_PARALLEL" -I{} bash -c 'run_target {}'
for target in "${after[@]}"; do
  bash -c 'run_target "$1"' _ "$target"
done
set -- "${parallel[@]#+}" "${after[@]#+}"

steps_failed=0
for target in "$@"; do
  status="failed $target 0 0"
  [[ -f $logs/$target.status ]] && status=$(cat "$logs/$target.status")
  read -r verdict _ seconds cpu <<<"$status"
  [[ $verdict == ok ]] || steps_failed=$((steps_failed + 1))
  {
    echo "== make $target"
    cat "$logs/$target.log" 2>/dev/null
    echo "make $target: $verdict after $seconds s, $cpu s of cpu"
  } | tee -a "$log"
done

counts=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log")
passed=$(echo "$counts" | awk '{s += $1} END {print s + 0}')
failed=$(echo "$counts" | awk '{s += $3} END {print s + 0}')
echo "make steps failed: $steps_failed"
echo "ci took $((SECONDS - start)) s on $cores cores with JOBS=$JOBS, TOP_JOBS=$TOP_JOBS and MUTANT_WORKERS=$MUTANT_WORKERS"
echo "$passed passed, $((failed + steps_failed)) failed"
[ "$steps_failed" -eq 0 ] && [ "$failed" -eq 0 ]
