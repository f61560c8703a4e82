#!/usr/bin/env bash
# Builds the top-level testbench once and runs the tests listed below.
# Usage: dv/run_top.sh [test ...]   (BUILD, RTL_LIST and JOBS may be set)
set -u
cd "$(dirname "$0")/.."

BUILD=${BUILD:-build}/top
RTL_LIST=${RTL_LIST:-${RTL_DIR:-rtl}/wtn.f}
JOBS=${JOBS:-$(nproc)}
CASES=${CASES:-build/cases}
mkdir -p "$BUILD/logs" "$CASES"

# testbench warnings waived: widths of int arithmetic in tasks, and the
# run-time delays of the bus-functional models
TB_WAIVERS="-Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Wno-ZERODLY"

if ! verilator --binary --timing --assert -O2 -j "$JOBS" --timescale 1ps/1ps $TB_WAIVERS \
    --top-module wtn_tb_top -Mdir "$BUILD/obj" -o wtn_tb \
    -F "$RTL_LIST" -F "$(dirname "$RTL_LIST")/chk/wtn_chk.f" -f dv/tb/tb.f >"$BUILD/logs/build.log" 2>&1; then
  tail -n 30 "$BUILD/logs/build.log"
  echo "build failed"
  exit 1
fi
if [[ ${1:-} == --build-only ]]; then
  exit 0
fi

# model cases: folder name, then the case description from the reference model
model_case() {
  local name=$1
  local json=dv/tests/cases/$name.json
  if [[ -f $json && -f dv/model/gen_case.py ]]; then
    local stale=0 source
    for source in "$json" dv/model/*.py dv/cut/*.sv; do
      [[ -f $CASES/$name/expect.txt && $CASES/$name/expect.txt -nt $source ]] || stale=1
    done
    if [[ $stale == 0 ]]; then
      echo "$CASES/$name"
      return
    fi
    if python3 dv/model/gen_case.py "$json" "$CASES/$name" >"$BUILD/logs/case_$name.log" 2>&1; then
      echo "$CASES/$name"
      return
    fi
    echo "case $name: generator failed, see $BUILD/logs/case_$name.log" >&2
  fi
  echo ""
}

case_arg() {
  local plusarg=$1
  local dir
  dir=$(model_case "$2")
  [[ -n $dir ]] && echo "+$plusarg=$dir"
}

SLICE_CASE=$(case_arg case run_slice_7)
KEYON_CASE=$(case_arg case keyon_32)
C1_CASE=$(case_arg case_c1 chain_len_1_one_chain)
C150_CASE=$(case_arg case_c150 chain_len_150_one_chain)

# name, seed and plusargs of every test
TESTS=(
  "run_slice 1 $SLICE_CASE"
  "slice_defects 2 $SLICE_CASE"
  "x_bound 3"
  "keyon 4 $KEYON_CASE"
  "abort_phases 5"
  "abort_capture 6"
  "abort_early 7"
  "qch_deny_retry 8"
  "qch_deny_all 9"
  "qch_timeouts 10"
  "qch_wake 11"
  "otp_retry 12"
  "otp_fatal 13"
  "otp_pready 14"
  "same_slice 15 $KEYON_CASE"
  "chain_len 16 $C1_CASE $C150_CASE"
  "pats_slices 17"
  "cfg_refused 18"
  "reset_session 19"
  "reset_handshake 20"
  "regs_reset 21"
  "regs_access 22"
  "regs_w1c 23"
)

run_one() {
  local name=$1
  local seed=$2
  shift 2
  local log=$BUILD/logs/$name.log
  timeout 900 "$BUILD/obj/wtn_tb" "+test=$name" "+seed=$seed" +verilator+rand+reset+2 \
    "+verilator+seed+$seed" "$@" >"$log" 2>&1
  if grep -q "^RESULT PASS $name " "$log"; then
    echo "PASS $name"
  else
    local reason
    reason=$(grep -m1 -E "ERROR|RESULT FAIL|%Error" "$log" | cut -c1-200)
    echo "FAIL $name: ${reason:-no result line}"
  fi
}
export -f run_one
export BUILD

SELECTED=("$@")
LIST=()
for entry in "${TESTS[@]}"; do
  read -r name _ <<<"$entry"
  if [[ ${#SELECTED[@]} -eq 0 || " ${SELECTED[*]} " == *" $name "* ]]; then
    LIST+=("$entry")
  fi
done

printf '%s\n' "${LIST[@]}" | xargs -P "$JOBS" -I{} bash -c 'run_one {}' | tee "$BUILD/logs/summary.txt"

passed=$(grep -c '^PASS' "$BUILD/logs/summary.txt")
failed=$(grep -c '^FAIL' "$BUILD/logs/summary.txt")
echo "$passed passed, $failed failed"
[[ $failed -eq 0 && $passed -eq ${#LIST[@]} ]]
