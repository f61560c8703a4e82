#!/usr/bin/env bash
# Runs the SymbiYosys proofs: dv/formal/run.sh [proof ...]
# A proof is <sby file>:<task>. A proof that fails, errors or is stopped by a limit counts as
# failed. Only a counterexample of a proof listed in dv/known_issues.txt counts as a known failure.
set -u
cd "$(dirname "$0")"
shown="${BUILD:-build}/formal"
build=$shown
[[ $build == /* ]] || build="../../$build"
mkdir -p "$build"

proofs=(
  wtn_fv_sync_handshake:async_reset
  wtn_fv_sync_handshake:sync_reset
  wtn_fv_sync_handshake:short_reset_slow_dst
  wtn_fv_sync_handshake:async_reset_slow_dst
  wtn_fv_sync_handshake:cover_dst_reset
  wtn_fv_sync_handshake:stopped_dst
  wtn_fv_sync_handshake:cover_stopped_dst
  wtn_fv_clk_mux:fast
  wtn_fv_clk_mux:slow
  wtn_fv_clk_mux:tester_reset_slow
  wtn_fv_sync_pulse:
  wtn_fv_sync_pulse:cover
  wtn_fv_rst_sync:
  wtn_fv_rst_sync:cover
  wtn_fv_tap:
  wtn_fv_occ:train
  wtn_fv_occ:switch
  wtn_fv_occ:switch_tester_reset
  wtn_fv_occ:phase
  wtn_fv_qch:prove
  wtn_fv_seq_abort:bmc
  wtn_fv_mask:
  wtn_fv_prpg:prove
  wtn_fv_prpg:cover
  wtn_fv_mbist:prove
  wtn_fv_mbist:cover
)
if [[ $# -gt 0 ]]; then
  proofs=("$@")
fi

# Limits are set in cpu time, which a loaded machine does not stretch. Every process of a proof,
# sby's solvers included, is stopped after CPU_LIMIT seconds of its own cpu, far above the
# longest measured proof. The wall-clock limit is only a backstop for a process that hangs.
CPU_LIMIT=${FORMAL_CPU_LIMIT:-1200}
WALL_LIMIT=${FORMAL_WALL_LIMIT:-10800}
export CPU_LIMIT WALL_LIMIT

# one proof, reported with its cpu seconds, those of sby and every solver it ran
run_one() {
  local file=${1%%:*}
  local task=${1#*:}
  local name=${file}${task:+_$task}
  rm -rf "$2/$name"
  (
    ulimit -t "$CPU_LIMIT"
    timeout "$WALL_LIMIT" sby -f "$file.sby" $task -d "$2/$name"
  ) >"$2/$name.log" 2>&1
  local status cpu
  status=$(grep -o 'DONE ([A-Z]*' "$2/$name.log" | tail -1 | cut -d'(' -f2)
  # times is a builtin and must not run in a subshell, which has no children
  times >"$2/$name.times"
  cpu=$(tail -1 "$2/$name.times" | awk '{ for (i = 1; i <= 2; i++) { split($i, t, /[ms]/); s += 60 * t[1] + t[2] } } END { printf "%.0f", s }')
  echo "$name ${status:-STOPPED} $cpu"
}
export -f run_one

passed=0
failed=0
known=0
while read -r name status cpu; do
  reason=$(grep -m1 "^formal $name " ../known_issues.txt | cut -d' ' -f3-)
  if [[ $status == PASS ]]; then
    passed=$((passed + 1))
    echo "PASS $name, $cpu s of cpu"
    [[ -n $reason ]] && echo "  listed as a known issue but passes: $reason"
  elif [[ -n $reason && $status == FAIL ]]; then
    known=$((known + 1))
    echo "KNOWN FAIL $name ($status): $reason"
  else
    failed=$((failed + 1))
    echo "FAIL $name ($status after $cpu s of cpu), see $shown/$name.log"
    grep -m 3 'failed assertion\|ERROR' "$build/$name.log"
  fi
done < <(printf '%s\n' "${proofs[@]}" | xargs -P 4 -I{} bash -c 'run_one "$1" "$2"' _ {} "$build" | sort)
[[ $known -gt 0 ]] && echo "$known known failures, listed in dv/known_issues.txt"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
