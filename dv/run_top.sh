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

# COVERAGE=1 counts lines, branches and cover points, one data file per test
COV_FLAGS=""
if [[ ${COVERAGE:-0} == 1 ]]; then
  COV_FLAGS="--coverage-line --coverage-user"
fi
mkdir -p "$BUILD/cov"

# the bench's c++ build peaks at about 1.5 GB with coverage counting
source scripts/memory_slots.sh

# -O1 in place of the default -Os roughly halves the cpu time of the c++ build. An OPT_FAST
# that the caller sets in MAKEFLAGS (the mutant runner's -O0) is left alone, because an
# assignment passed by verilator's -MAKEFLAGS would override it
CXX_OPT=(-MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1")
[[ ${MAKEFLAGS:-} == *OPT_FAST=* ]] && CXX_OPT=()

# OUTPUT_GROUPS=0 (the mutant runner's) compiles every generated file on its own in place of a
# few concatenated ones, so that a mutant's build misses ccache only on the files that changed
[[ -n ${OUTPUT_GROUPS:-} ]] && CXX_OPT+=(--output-groups "$OUTPUT_GROUPS")

build_bench() {
  take_memory 2
  if ! verilator --binary --timing --assert -O2 "${CXX_OPT[@]}" -j "$JOBS" --timescale 1ps/1ps $TB_WAIVERS $COV_FLAGS \
      --top-module wtn_tb_top -Mdir "$BUILD/obj" -o wtn_tb \
      dv/tests/top/t_watchdog.vlt dv/tests/top/t_coverage.vlt -F "$RTL_LIST" -F "$(dirname "$RTL_LIST")/chk/wtn_chk.f" -f dv/tb/tb.f >"$BUILD/logs/build.log" 2>&1; then
    release_memory
    tail -n 30 "$BUILD/logs/build.log"
    echo "build failed"
    return 1
  fi
  release_memory
}
if [[ ${1:-} == --build-only ]]; then
  build_bench
  exit
fi

# case arguments only name the case here. The cases of the selected tests are
# generated further down, side by side and while the testbench builds
CASE_KINDS=$BUILD/logs/case_kinds.txt
CASES_FAILED=$BUILD/logs/cases_failed.txt
: >"$CASE_KINDS"
: >"$CASES_FAILED"

# model cases from the reference model
case_arg() {
  local plusarg=$1
  local name=$2
  [[ -f dv/tests/cases/$name.json && -f dv/model/gen_case.py ]] || return 0
  echo "model $name" >>"$CASE_KINDS"
  echo "+$plusarg=$CASES/$name"
}

# ATE cases: the stream and configuration of an ATE session from the reference model
ate_case() {
  local name=$1
  local plusarg=${2:-ate_case}
  [[ -f dv/tests/cases/$name.json && -f dv/model/gen_ate_case.py ]] || return 0
  echo "ate $name" >>"$CASE_KINDS"
  echo "+$plusarg=$CASES/$name"
}

# memory BIST cases: the memory test of the reference model over a logic session, which the case
# carries itself or takes from the model case it names
mbist_case() {
  local name=$1
  local plusarg=${2:-mbist_case}
  local logic
  [[ -f dv/tests/cases/$name.json && -f dv/model/gen_mbist_case.py ]] || return 0
  echo "mbist $name" >>"$CASE_KINDS"
  logic=$(sed -n 's/.*"logic": *"\([^"]*\)".*/\1/p' "dv/tests/cases/$name.json")
  if [[ -n $logic ]]; then
    echo "+$plusarg=$CASES/$name $(case_arg case "$logic")"
  else
    echo "+$plusarg=$CASES/$name +case=$CASES/$name"
  fi
}

# generates the stale cases of one kind, each under a lock of its own, so that
# runs sharing CASES (the mutants in ci) never write a case at the same time
generate_cases() {
  local kind=$1
  shift
  local file generator stale=() sources name lock seed logic
  case $kind in
    model) file=expect.txt generator=(python3 dv/model/gen_case.py) ;;
    ate) file=ate_stream.txt generator=(python3 dv/model/gen_ate_case.py) ;;
    mbist) file=mbist.txt generator=(python3 dv/model/gen_mbist_case.py) ;;
    random_lbist) file=random.txt generator=(python3 dv/model/gen_random_case.py --out "$CASES") ;;
    random_ate) file=random_ate.txt generator=(python3 dv/model/gen_random_case.py --ate --out "$CASES") ;;
    random_los) file=random.txt generator=(python3 dv/model/gen_random_case.py --los --out "$CASES") ;;
    random_phase) file=random.txt generator=(python3 dv/model/gen_random_case.py --phase --out "$CASES") ;;
    random_tp) file=random.txt generator=(python3 dv/model/gen_random_case.py --tp --out "$CASES") ;;
    random_mbist) file=mbist.txt generator=(python3 dv/model/gen_random_case.py --mbist --out "$CASES") ;;
  esac
  mkdir -p "$CASES/locks"
  for name in "$@"; do
    exec {lock}>"$CASES/locks/$name"
    flock "$lock"
    sources=(dv/model/*.py dv/cut/*.sv)
    [[ $kind == random_* ]] || sources+=("dv/tests/cases/$name.json")
    if [[ $kind == mbist ]]; then
      logic=$(sed -n 's/.*"logic": *"\([^"]*\)".*/\1/p' "dv/tests/cases/$name.json")
      [[ -z $logic ]] || sources+=("dv/tests/cases/$logic.json")
    fi
    for source in "${sources[@]}"; do
      if [[ ! $CASES/$name/$file -nt $source ]]; then
        rm -f "$CASES/$name/$file"
        stale+=("$name")
        break
      fi
    done
  done
  [[ ${#stale[@]} -gt 0 ]] || return 0

  # one generator call for the whole group. It removes the file of a case that fails, and a
  # crash or a kill, which may leave a case half written, drops the group's files
  local start=$SECONDS log=$BUILD/logs/case_${stale[0]}.log status
  for name in "${stale[@]}"; do
    if [[ $kind == random_* ]]; then
      generator+=("${name##*_}")
    else
      generator+=("dv/tests/cases/$name.json" "$CASES/$name")
    fi
  done
  "${generator[@]}" >"$log" 2>&1
  status=$?
  if ((status > 1)); then
    for name in "${stale[@]}"; do
      rm -f "$CASES/$name/$file"
    done
  fi
  for name in "${stale[@]}"; do
    if [[ -f $CASES/$name/$file ]]; then
      echo "$name $((SECONDS - start))" >>"$BUILD/logs/case_times.txt"
    else
      echo "$name" >>"$CASES_FAILED"
      echo "case $name: generator failed, see $log" >&2
    fi
  done
}
export -f generate_cases
export CASES CASES_FAILED

# numba's compiled kernels, kept for every generator call of the run
export NUMBA_CACHE_DIR=${NUMBA_CACHE_DIR:-$PWD/$BUILD/numba}

SLICE_CASE=$(case_arg case run_slice_7)
KEYON_CASE=$(case_arg case keyon_32)
C1_CASE=$(case_arg case_c1 chain_len_1_one_chain)
C150_CASE=$(case_arg case_c150 chain_len_150_one_chain)
DIAG_DEFECT_CASES="$(case_arg case diag_stuck) $(case_arg case2 diag_slow)"
DIAG_KEYON_CASE=$(case_arg case diag_keyon)
DIAG_NO_FAIL_CASE=$(case_arg case diag_no_fail)
DIAG_LONG_CASES="$(case_arg case diag_long) $(case_arg case2 diag_chain_len_1)"
DIAG_OTP_CASE=$(case_arg case diag_otp)
DIAG_SMALL_CASE=$(case_arg case diag_small)

# numbered model cases of one test, +<plusarg><n> and +<plusarg>_cases
case_list() {
  local plusarg=$1
  local index=0
  local name
  shift
  local args="+${plusarg}_cases=$#"
  for name in "$@"; do
    args+=" $(case_arg "$plusarg$index" "$name")"
    index=$((index + 1))
  done
  echo "$args"
}
CAPTURE_NAMES=$(find dv/tests/cases -name 'capture_*.json' -printf '%f\n' | sed 's/\.json$//' | sort)
REFUSED_NAMES=$(find dv/tests/cases -name 'refused_*.json' ! -name 'refused_phase_*' -printf '%f\n' | sed 's/\.json$//' | sort)
CAPTURE_CASES=$(case_list capture $CAPTURE_NAMES)
LOS_SLICE_CASE=$(case_arg case los_run_slice_7)
LOS_KEYON_CASE=$(case_arg case los_keyon_32)
LOS_LEN_CASES=$(case_list los_len los_chain_len_1_pats_16 los_chain_len_1_pats_1024 los_chain_len_150_pats_16 \
  los_chain_len_150_pats_1024)
LOS_MASK_CASES=$(case_list los_mask $(find dv/tests/cases -name 'los_mask_*.json' -printf '%f\n' | sed 's/\.json$//' | sort -V))
LOS_SWITCH_CASES=$(case_list los_switch los_switch_los los_switch_loc)
LOS_DIAG_CASES="$(case_arg case los_diag_stuck) $(case_arg case2 los_diag_slow)"
LOS_REFUSED_CASES=$(case_list los_refused $(find dv/tests/cases -name 'refused_los_*.json' -printf '%f\n' | sed 's/\.json$//' | sort))
REFUSED_CASES="$(case_list refused $REFUSED_NAMES) $(case_arg capture0 capture_ramp)"
PHASE_SLICE_CASES=$(case_list phase_slice phase_slice_0 phase_slice_5 phase_slice_a phase_slice_3 phase_slice_f)
PHASE_CASES=$(case_list phase phase_stagger_5 phase_mask_a phase_chain_len_1_f phase_keyon_4_3)
PHASE_SWEEP_CASES="$(case_arg case phase_sweep_5) $(case_arg case2 phase_sweep_chain_len_1_f)"
PHASE_DIAG_CASES="$(case_arg case diag_stuck) $(case_arg case2 diag_slow)"
TP_KEYON_CASE=$(case_arg case tp_keyon_32)
TP_RELEASE_CASES="$(case_arg case run_slice_7) $(case_arg case2 keyon_4_short_chain)"
TP_OBS_CASES="$(case_arg case tp_obs) $(case_arg case2 tp_obs_group_mask)"
TP_ATE_CASES="$(ate_case tp_ate) $(ate_case ate_basic ate_case2)"
TP_DIAG_CASES="$(case_arg case tp_diag_stuck) $(case_arg case2 diag_stuck)"
PHASE_REFUSED_CASES="$(case_list phase_refused $(find dv/tests/cases -name 'refused_phase_*.json' -printf '%f\n' | sed 's/\.json$//' | sort)) $(ate_case ate_basic)"

# name, seed and plusargs of every test
TESTS=(
  "run_slice 1 $SLICE_CASE"
  "run_slice_64mhz 127 $SLICE_CASE +sys_high=7813 +sys_low=7812"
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
  "reset_short 91"
  "reset_handshake 20"
  "regs_reset 21"
  "regs_access 22"
  "regs_w1c 23"
  "tap_idcode_bypass 40"
  "tap_comp_status 41"
  "tap_trst_static 42 +tck_static +tst_static"
  "ate_session_basic 43 $(ate_case ate_basic) $SLICE_CASE"
  "ate_session_stagger 44 $(ate_case ate_stagger) $SLICE_CASE"
  "ate_session_short 45 $(ate_case ate_short) $SLICE_CASE"
  "ate_session_observe 46 $(ate_case ate_observe) $SLICE_CASE"
  "ate_clock_stop 47 $(ate_case ate_basic)"
  "ate_abort 48"
  "ate_abort_parked 49"
  "ate_overrun 50"
  "ate_refused 51"
  "ate_tst_reset 52"
  "ate_jtag_reset 53"
  "ate_end_abort 54"
  "ate_end_stop 55"
  "ate_end_wake 56"
  "ate_end_tst_reset 67"
  "ate_end_jtag_reset 68"
  "ate_watchdog 57"
  "ate_qactive 58"
  "ate_trst_short 59"
  "ate_tst_short 69"
  "ate_jtag_torn 65"
  "ate_reset_first 66"
  "ate_sys_reset_1 87 $SLICE_CASE $(ate_case ate_basic)"
  "ate_sys_reset_2 88 $SLICE_CASE $(ate_case ate_basic)"
  "ate_sys_reset_20 89 $SLICE_CASE $(ate_case ate_basic)"
  "ate_end_slice_host 122 $SLICE_CASE"
  "ate_end_slice_reset 123 $SLICE_CASE $(ate_case ate_basic)"
  "keyon_ate_slice 124 $SLICE_CASE $(case_arg keyon_case keyon_2_pats_16) $(ate_case ate_basic)"
  "ate_parked_slice 125 $SLICE_CASE"
  "diag_defects 24 $DIAG_DEFECT_CASES"
  "diag_keyon 25 $DIAG_KEYON_CASE"
  "diag_no_fail 26 $DIAG_NO_FAIL_CASE"
  "diag_long 27 $DIAG_LONG_CASES"
  "diag_otp 28 $DIAG_OTP_CASE"
  "diag_control 29 $DIAG_SMALL_CASE"
  "diag_buffer 30 $DIAG_SMALL_CASE"
  "diag_abort_unload 126 $(case_arg case diag_abort_unload)"
  "diag_short_buffer 129 $(case_arg case diag_abort_unload)"
  "watchdog 31"
  "net_sibs 60"
  "net_access 61 $SLICE_CASE"
  "net_diag_read 62 $(case_arg case diag_stuck)"
  "net_meet 63"
  "net_trst 64 +tck_static"
  "net_reset_first 73"
  "capture_trains 70 $CAPTURE_CASES"
  "capture_refused 71 $REFUSED_CASES"
  "capture_ate_masked 72"
  "cmd_answer 90"
  "los_run_slice 92 $LOS_SLICE_CASE"
  "los_keyon 93 $LOS_KEYON_CASE"
  "los_chain_len 94 $LOS_LEN_CASES"
  "los_masks 95 $LOS_MASK_CASES"
  "los_switch 96 $LOS_SWITCH_CASES"
  "los_abort 97"
  "los_diag 98 $LOS_DIAG_CASES"
  "los_refused 99 $LOS_REFUSED_CASES"
  "phase_slice 100 $PHASE_SLICE_CASES"
  "phase_keyon_5 101 $KEYON_CASE"
  "phase_keyon_a 102 $KEYON_CASE"
  "phase_keyon_3 103 $KEYON_CASE"
  "phase_keyon_f 104 $KEYON_CASE"
  "phase_cases 105 $PHASE_CASES"
  "phase_abort 106 $PHASE_SWEEP_CASES"
  "phase_reset 107 $PHASE_SWEEP_CASES"
  "phase_reset_1 110 $PHASE_SWEEP_CASES +phase_reset_cycles=1"
  "phase_diag 108 $PHASE_DIAG_CASES"
  "phase_refused 109 $PHASE_REFUSED_CASES"
  "tp_keyon 111 $TP_KEYON_CASE"
  "tp_keyon_los 112 $(case_arg case tp_los_keyon_32)"
  "tp_keyon_5 113 $TP_KEYON_CASE"
  "tp_release 114 $TP_RELEASE_CASES"
  "tp_obs 115 $TP_OBS_CASES"
  "tp_abort 116"
  "tp_reset 117"
  "tp_ate 118 $TP_ATE_CASES"
  "tp_budget 119 $(case_arg case tp_budget_718)"
  "tp_otp 120 $(case_arg case tp_otp)"
  "tp_diag 121 $TP_DIAG_CASES"
  "los_qactive 82 $(case_arg case los_mask_0)"
  "los_watchdog 83 $(case_arg case los_mask_0)"
  "los_sys_reset_1 84 $(case_arg case los_mask_0) +los_reset_cycles=1"
  "los_sys_reset_2 85 $(case_arg case los_mask_0) +los_reset_cycles=2"
  "los_sys_reset_20 86 $(case_arg case los_mask_0) +los_reset_cycles=20"
)

# memory bist: march, faults and session limits
TESTS+=(
  "mbist_clean_keyon 130 $(mbist_case mbist_clean_keyon)"
  "mbist_clean_slice 131 $(mbist_case mbist_clean_slice)"
  "mbist_clean_los 132 $(mbist_case mbist_clean_los)"
  "mbist_clean_tp 133 $(mbist_case mbist_clean_tp)"
  "mbist_faults_keyon 134 $(mbist_case mbist_faults_keyon)"
  "mbist_faults_slice 135 $(mbist_case mbist_faults_slice)"
  "mbist_faults_junk 136 $(mbist_case mbist_faults_junk) +mem_junk"
  "mbist_address_keyon 137 $(mbist_case mbist_address_keyon)"
  "mbist_address_big 138 $(mbist_case mbist_address_big)"
  "mbist_address_slice 139 $(mbist_case mbist_address_slice)"
  "mbist_march_keyon 140 $(mbist_case mbist_march_keyon)"
  "mbist_march_slice 141 $(mbist_case mbist_march_slice)"
  "mbist_keyon_limit 142 $(mbist_case mbist_limits)"
  "mbist_slice_limit 143 $(mbist_case mbist_slice_limit)"
  "mbist_stop 144 $(mbist_case mbist_stop)"
  "mbist_logic_fail 145 $(mbist_case mbist_logic_fail)"
)

# memory bist: configuration checks, ends and resets. The end tests run cases 1001 to 1004 of the
# random memory bist generator, whose sessions are drawn so that every aim occurs
TESTS+=(
  $(printf 'random_mbist random_mbist_%s\n' 1001 1002 1003 1004 >>"$CASE_KINDS")
  "mbist_regs 150"
  "mbist_net 151"
  "mbist_checks 152"
  "mbist_answer 153"
  "mbist_segments 154"
  "mbist_clear 155"
  "mbist_idle 156 $(case_arg case diag_small)"
  "mbist_end_abort 157 +case=$CASES/random_mbist_1001"
  "mbist_end_wake 158 +case=$CASES/random_mbist_1002"
  "mbist_end_reset 159 +case=$CASES/random_mbist_1003"
  "mbist_end_watchdog 160 +case=$CASES/random_mbist_1004"
  "mbist_progress 161 $(mbist_case mbist_progress) +watchdog=60000"
  "mbist_refusals 162 $(mbist_case mbist_refusals) +watchdog=400000"
  "mbist_net_run 163 $(mbist_case mbist_net_session) +watchdog=250000"
  "mbist_reset_op 164 $(mbist_case mbist_reset_op) +watchdog=40000"
)

# ATE requests with clk_tst parked through a power-up, a reset or a session's end. Each
# ate_parked_reset_<n> starts from the power-up state of its seed, with clk_tst stopped from power-up
PARKED_CASES="$(ate_case ate_parked_reset parked_case0) $(ate_case ate_parked_stagger parked_case1)"
PARKED_CASES+=" $(ate_case ate_parked_tp parked_case2) $(ate_case ate_parked_long parked_case3)"
TESTS+=(
  "ate_parked_end_abort 217 $PARKED_CASES"
  "ate_parked_end_stop 218 $PARKED_CASES"
  "ate_parked_sys_shift 219 $PARKED_CASES"
)
for ((seed = 1; seed <= 16; seed++)); do
  TESTS+=("ate_parked_reset_$seed $((200 + seed)) +tst_static $PARKED_CASES")
done

# constrained-random seeds of dv/model/gen_random_case.py, one test each;
# RANDOM_SEEDS, RANDOM_ATE_SEEDS, RANDOM_LOS_SEEDS, RANDOM_PHASE_SEEDS, RANDOM_TP_SEEDS and RANDOM_MBIST_SEEDS set how
# many, and the argument 'random' selects all of them
RANDOM_SEEDS=${RANDOM_SEEDS:-20}
RANDOM_ATE_SEEDS=${RANDOM_ATE_SEEDS:-8}
RANDOM_LOS_SEEDS=${RANDOM_LOS_SEEDS:-8}
RANDOM_PHASE_SEEDS=${RANDOM_PHASE_SEEDS:-8}
RANDOM_TP_SEEDS=${RANDOM_TP_SEEDS:-8}
RANDOM_MBIST_SEEDS=${RANDOM_MBIST_SEEDS:-8}
random_tests() {
  local kind=$1
  local count=$2
  local plusarg=case seed name
  [[ $kind == ate ]] && plusarg=ate_case
  for ((seed = 1; seed <= count; seed++)); do
    name=random_${kind}_$seed
    echo "random_$kind $name" >>"$CASE_KINDS"
    TESTS+=("$name $seed +$plusarg=$CASES/$name")
  done
}
random_tests lbist "$RANDOM_SEEDS"
random_tests ate "$RANDOM_ATE_SEEDS"
random_tests los "$RANDOM_LOS_SEEDS"
random_tests phase "$RANDOM_PHASE_SEEDS"
random_tests tp "$RANDOM_TP_SEEDS"
random_tests mbist "$RANDOM_MBIST_SEEDS"

run_one() {
  local name=$1
  local seed=$2
  shift 2
  local log=$BUILD/logs/$name.log
  local start=$SECONDS argument
  for argument in "$@"; do
    if [[ $argument == +*="$CASES"/* ]] && grep -qx "${argument##*/}" "$CASES_FAILED"; then
      echo "FAIL $name: case ${argument##*/} was not generated"
      return
    fi
  done
  rm -f "$BUILD/cov/$name.dat"

  # the testbench's cycle watchdog judges a hang. The cpu limit and the wall-clock backstop are
  # far above any test and only stop a runaway, which fails
  local status cpu
  read -r status cpu < <(
    ulimit -t "$CPU_LIMIT" || {
      echo "125 0"
      exit
    }
    timeout "$WALL_LIMIT" "$BUILD/obj/wtn_tb" "+test=$name" "+seed=$seed" +verilator+rand+reset+2 \
      "+verilator+seed+$seed" "+verilator+coverage+file+$BUILD/cov/$name.dat" "$@" >"$log" 2>&1
    status=$?
    # times must not run in a pipeline, whose subshell has no children
    times >"$log.times"
    tail -1 "$log.times" | awk -v status=$status '{ for (i = 1; i <= 2; i++) { split($i, t, /[ms]/); s += 60 * t[1] + t[2] } printf "%d %.1f\n", status, s }'
  )
  echo "$name $((SECONDS - start)) ${cpu:-0}" >>"$BUILD/logs/test_times.txt"
  if [[ ${status:-125} == 124 ]]; then
    echo "FAIL $name: stopped by the wall-clock backstop after $WALL_LIMIT s"
  elif [[ ${status:-125} == 125 ]]; then
    echo "FAIL $name: no cpu limit could be set"
  elif ((status > 128)); then
    echo "FAIL $name: ended by signal $((status - 128)) after $cpu s of cpu, the cpu limit is $CPU_LIMIT s"
  elif grep -q "^RESULT PASS $name " "$log"; then
    echo "PASS $name"
  else
    local reason
    reason=$(grep -m1 -E "ERROR|RESULT FAIL|%Error" "$log" | cut -c1-200)
    if grep -q "^top $name " dv/known_issues.txt; then
      echo "KNOWN FAIL $name: $(grep -m1 "^top $name " dv/known_issues.txt | cut -d' ' -f3-)"
    else
      echo "FAIL $name: ${reason:-no result line}"
    fi
  fi
}
export -f run_one
export BUILD

# cpu seconds of one test and wall seconds, each far above the longest test and a whole ci run
CPU_LIMIT=${CPU_LIMIT:-3600}
WALL_LIMIT=${WALL_LIMIT:-10800}
export CPU_LIMIT WALL_LIMIT

# 32-slice KEYON runs at the other PHASE values, which only repeat the coverage of phase_keyon_5
# and phase_slice. The argument 'release' selects them (make test-release) and a run without
# arguments leaves them out.
RELEASE_TESTS="phase_keyon_a phase_keyon_3 phase_keyon_f"

SELECTED=("$@")
if [[ ${#SELECTED[@]} -eq 0 ]]; then
  rm -f "$BUILD"/cov/*.dat
fi
LIST=()
for entry in "${TESTS[@]}"; do
  read -r name _ <<<"$entry"
  if [[ ${#SELECTED[@]} -eq 0 && " $RELEASE_TESTS " == *" $name "* ]]; then
    continue
  fi
  if [[ ${#SELECTED[@]} -eq 0 || " ${SELECTED[*]} " == *" $name "* || ($name == random_* && " ${SELECTED[*]} " == *" random "*) ||
    (" $RELEASE_TESTS " == *" $name "* && " ${SELECTED[*]} " == *" release "*) ]]; then
    LIST+=("$entry")
  fi
done

# a selected name with no test fails, so a misspelt test never passes by not running
UNKNOWN=()
for name in "${SELECTED[@]}"; do
  [[ $name == random || $name == release || $name == --* ]] && continue
  found=0
  for entry in "${LIST[@]}"; do
    [[ ${entry%% *} == "$name" ]] && found=1
  done
  [[ $found == 1 ]] || UNKNOWN+=("$name")
done

# longest cases and tests, started first, and random seeds per generator call
SLOW_CASES="keyon_32 los_keyon_32 tp_keyon_32 tp_los_keyon_32 diag_keyon diag_stuck los_diag_stuck los_diag_slow"
SLOW_CASES+=" capture_stagger_max"
SLOW_TESTS="diag_keyon keyon los_keyon tp_keyon tp_keyon_los tp_keyon_5 phase_keyon_5 phase_keyon_a phase_keyon_3"
SLOW_TESTS+=" phase_keyon_f same_slice mbist_keyon_limit"
SLOW_TESTS+=" diag_long diag_defects los_diag phase_diag ate_end_stop net_diag_read ate_end_abort"
RANDOM_GROUP=8
CASE_GROUP=12

# cases of the selected tests, the longest first, while the testbench builds
build_bench &
build=$!
declare -A KIND NEEDED
while read -r kind name; do
  KIND[$name]=$kind
done <"$CASE_KINDS"
for entry in "${LIST[@]}"; do
  for word in $entry; do
    [[ $word == +*="$CASES"/* ]] && NEEDED[${word##*/}]=1
  done
done
: >"$BUILD/logs/case_times.txt"
{
  for kind in random_lbist random_ate random_los random_phase random_tp random_mbist; do
    for name in "${!NEEDED[@]}"; do
      [[ ${KIND[$name]:-} == "$kind" ]] && echo "$name"
    done | sort -t_ -k3 -n | xargs -r -n "$RANDOM_GROUP" echo "$kind"
  done
  for name in $SLOW_CASES; do
    [[ -n ${NEEDED[$name]:-} && -n ${KIND[$name]:-} ]] && echo "${KIND[$name]} $name"
  done
  for kind in model ate mbist; do
    for name in "${!NEEDED[@]}"; do
      [[ ${KIND[$name]:-} == "$kind" && " $SLOW_CASES " != *" $name "* ]] && echo "$name"
    done | sort | xargs -r -n "$CASE_GROUP" echo "$kind"
  done
} | xargs -r -d '\n' -n 1 -P "$JOBS" bash -c 'generate_cases $1' _
wait "$build" || exit 1

# the longest tests start first, so that none of them is left running alone at the end
: >"$BUILD/logs/test_times.txt"
ORDERED=()
for name in $SLOW_TESTS; do
  for entry in "${LIST[@]}"; do
    [[ ${entry%% *} == "$name" ]] && ORDERED+=("$entry")
  done
done
for entry in "${LIST[@]}"; do
  [[ " $SLOW_TESTS " == *" ${entry%% *} "* ]] || ORDERED+=("$entry")
done
printf '%s\n' "${ORDERED[@]}" | xargs -P "$JOBS" -I{} bash -c 'run_one {}' | tee "$BUILD/logs/summary.txt"
for name in "${UNKNOWN[@]}"; do
  echo "FAIL $name: no such test" | tee -a "$BUILD/logs/summary.txt"
done

passed=$(grep -c '^PASS' "$BUILD/logs/summary.txt")
failed=$(grep -c '^FAIL' "$BUILD/logs/summary.txt")
known=$(grep -c '^KNOWN FAIL' "$BUILD/logs/summary.txt")
[[ $known -gt 0 ]] && echo "$known known failures, listed in dv/known_issues.txt"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 && $((passed + known)) -eq ${#LIST[@]} ]]
