#!/usr/bin/env bash
# Builds and runs one unit bench: dv/unit/run.sh UNIT [--build-only] [test ...]
# Tests come from dv/unit/UNIT/tests.txt, those of occ_ns (the occ bench with the
# rtl on a 1 ns unit) are the _64mhz tests of occ. Failures listed in
# dv/known_issues.txt are reported as known and do not fail the run. A test stopped
# by its CPU-time limit or by the wall-clock backstop always fails.
set -u
cd "$(dirname "$0")/../.."
unit=$1
shift
rtl=${RTL_DIR:-rtl}
build="${BUILD:-build}/unit/$unit"
JOBS=${JOBS:-$(nproc)}
mkdir -p "$build"

# verilator's c++ builds go through ccache where it is installed
export OBJCACHE=${OBJCACHE-$(command -v ccache)}

# c++ optimization of the bench (verilator's -Os where empty), unless the caller sets
# OPT_FAST in MAKEFLAGS, and the cpu seconds of one test, far above the slowest test of
# the unit. The wall-clock backstop is far above a whole ci run.
opt=
cpu_limit=1800
wall_limit=10800

# bench sources and the checkers bound into it
sources=("$rtl/wtn_pkg.sv" "$rtl/wtn_tables_pkg.sv" "$rtl"/wtn_*_if.sv dv/unit/wtn_unit_pkg.sv)
cflags=()
top=${unit}_tb
tests=dv/unit/$unit/tests.txt
timescale=1ps/1ps
case $unit in
  occ)
    checkers=(wtn_occ_chk wtn_occ_inv_chk wtn_sync_chk)
    bench=(dv/unit/occ/occ_tb.sv)
    ;;
  occ_ns)
    # The occ bench again, with the rtl and the checkers on the usual 1 ns unit and 1 ps
    # precision. The bench declares its own 1 ps unit.
    checkers=(wtn_occ_chk wtn_occ_inv_chk wtn_sync_chk)
    bench=(dv/unit/occ/occ_tb.sv)
    top=occ_tb
    tests=$build/tests.txt
    grep '_64mhz' dv/unit/occ/tests.txt >"$tests"
    timescale=1ns/1ps
    # its tests take a few seconds in all, far less than an optimized c++ build
    opt=-O0
    ;;
  seq)
    checkers=(wtn_seq_chk wtn_qch_chk wtn_xctl_chk)
    bench=(dv/unit/seq/seq_tb.sv)
    opt=-O1
    # loops of more than 8 passes stay loops, because unrolling the bench's longer loops took
    # three quarters of the verilation and nearly doubled the c++
    cflags=(--unroll-count 8)
    cpu_limit=600
    ;;
  misr)
    checkers=(wtn_misr_chk wtn_prpg_chk)
    bench=(dv/unit/misr/misr_tb.sv)
    opt=-O1
    cpu_limit=300
    ;;
  sync)
    checkers=(wtn_sync_chk)
    bench=(dv/unit/sync/sync_tb.sv)
    opt=-O1
    cpu_limit=300
    ;;
  tap)
    checkers=(wtn_tap_chk wtn_sync_chk wtn_acc_chk wtn_net_chk)
    bench=(dv/tb/wtn_tb_jtag_pkg.sv dv/unit/tap/tap_tb.sv)
    build_memory=2
    # the bench's main process is one large coroutine, which takes longer to build at -O1
    # than its tests save
    opt=-O0
    cpu_limit=300
    ;;
  diag)
    checkers=(wtn_diag_chk)
    bench=(dv/unit/diag/diag_tb.sv)
    opt=-O1
    cpu_limit=300
    ;;
  gold)
    checkers=(wtn_gold_chk)
    bench=(dv/unit/gold/gold_otp_pkg.sv dv/unit/gold/gold_otp.sv dv/unit/gold/gold_tb.sv)
    opt=-O1
    cpu_limit=300
    ;;
  ate)
    checkers=(wtn_ate_chk wtn_dec_chk wtn_cmp_chk wtn_sync_chk)
    bench=(dv/unit/ate/ate_tb.sv)
    opt=-O1
    cpu_limit=300
    # x from an out-of-range select or an unassigned branch takes a random value per run
    cflags=(--x-assign unique)
    ;;
  mbist)
    checkers=()
    bench=(dv/unit/mbist/mbist_tb.sv)
    opt=-O1
    cpu_limit=300
    ;;
  *)
    echo "unknown unit $unit"
    exit 2
    ;;
esac
for checker in "${checkers[@]}"; do
  sources+=("$rtl/chk/$checker.sv")
done

# COVERAGE=1 counts lines, branches and cover points, one data file per test and seed.
# Only the points of rtl/ are read, so the bench and the checkers count none.
coverage=()
if [[ ${COVERAGE:-0} == 1 ]]; then
  printf '%s\n' '`verilator_config' 'coverage_off -file "dv/*"' "coverage_off -file \"$rtl/chk/*\"" \
    >"$build/coverage.vlt"
  coverage=(--coverage-line --coverage-user "$build/coverage.vlt")
fi
mkdir -p "$build/cov"
if [[ -n $opt && ${MAKEFLAGS:-} != *OPT_FAST=* ]]; then
  cflags+=(-MAKEFLAGS "OPT_FAST=$opt")
fi

# peak memory of the c++ build in gigabytes, measured with coverage counting
source scripts/memory_slots.sh
take_memory "${build_memory:-1}"

if ! verilator --binary -j "$JOBS" "${cflags[@]}" "${coverage[@]}" --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --timescale "$timescale" --top-module "$top" -y "$rtl" -y "$rtl/chk" +libext+.sv \
    -Mdir "$build/obj" -o "$top" "${sources[@]}" "${bench[@]}" >"$build/build.log" 2>&1; then
  tail -20 "$build/build.log"
  echo "build failed, see $build/build.log"
  exit 1
fi
release_memory
if [[ ${1:-} == --build-only ]]; then
  exit 0
fi

# the memory bist cases, with the expected bus and results, come from the reference model
if [[ $unit == mbist ]]; then
  if ! python3 dv/unit/mbist/gen_cases.py "$build/cases" >"$build/cases.log" 2>&1; then
    tail -20 "$build/cases.log"
    echo "case generation failed, see $build/cases.log"
    exit 1
  fi
fi

selected=("$@")
if [[ ${#selected[@]} -eq 0 ]]; then
  rm -f "$build"/cov/*.dat
fi
# one test and seed, reported as one PASS, KNOWN FAIL or FAIL line
run_test() {
  local name=$1
  local seed=$2
  local args=(+test="$name" +seed="$seed")
  local log="$build/${name}_$seed.log"
  if [[ $unit == gold ]]; then
    python3 dv/unit/gold/otp_image.py --seed "$seed" --out "$build/otp_${name}_$seed.hex"
    args+=(+image="$build/otp_${name}_$seed.hex")
  fi
  if [[ $unit == mbist ]]; then
    args+=(+cases="$build/cases")
  fi
  # source flops power up at random values, as they do in silicon with tck and clk_tst stopped
  if [[ $unit == sync || $unit == tap || $unit == ate ]]; then
    args+=(+verilator+rand+reset+2 +verilator+seed+"$seed")
  fi
  args+=(+verilator+coverage+file+"$build/cov/${name}_$seed.dat")
  rm -f "$build/cov/${name}_$seed.dat"

  # the bench's cycle watchdog judges a hang, the limits only stop a runaway process
  local status cpu
  (
    ulimit -S -t "$cpu_limit"
    ulimit -H -t $((cpu_limit + 30))
    timeout "$wall_limit" "$build/obj/$top" "${args[@]}" >"$log" 2>&1
    status=$?
    # times must not run in a pipeline, whose subshell has no children
    times >"$build/${name}_$seed.times"
    exit $status
  )
  status=$?
  cpu=$(tail -1 "$build/${name}_$seed.times" | awk '{ for (i = 1; i <= 2; i++) { split($i, t, /[ms]/); s += 60 * t[1] + t[2] } } END { printf "%.3f", s }')
  echo "$cpu" >"$build/${name}_$seed.cpu"
  if [[ $status -eq 124 ]]; then
    echo "stopped by the wall-clock backstop of $wall_limit s" >>"$log"
    echo "FAIL $name seed $seed, stopped by the wall-clock backstop of $wall_limit s, see $log"
  elif [[ $status -eq 152 ]] || { [[ $status -gt 128 ]] && awk -v c="$cpu" -v l="$cpu_limit" 'BEGIN { exit !(c >= l) }'; }; then
    echo "stopped by the cpu-time limit of $cpu_limit s" >>"$log"
    echo "FAIL $name seed $seed, stopped by the cpu-time limit of $cpu_limit s, see $log"
  elif [[ $status -eq 0 ]] && grep -q "^PASS $name" "$log"; then
    echo "PASS $name seed $seed"
  elif grep -q "^unit-$unit $name " dv/known_issues.txt; then
    echo "KNOWN FAIL $name seed $seed: $(grep -m1 "^unit-$unit $name " dv/known_issues.txt | cut -d' ' -f3-)"
  else
    local errors
    errors=$(grep -m 5 "error" "$log" | sed 's/^/  /')
    printf '%s\n' "FAIL $name seed $seed, see $log" ${errors:+"$errors"}
  fi
}
export -f run_test
export unit build top cpu_limit wall_limit

# tests run side by side, JOBS at a time
results=$build/results.txt
rm -f "$build"/*.cpu
listed=" $(awk '{print $1}' "$tests" | tr '\n' ' ') "
while read -r name seed; do
  if [[ ${#selected[@]} -eq 0 || " ${selected[*]} " == *" $name "* ]]; then
    echo "$name $seed"
  fi
done <"$tests" | xargs -r -d '\n' -n 1 -P "$JOBS" bash -c 'run_test $1' _ >"$results"
for name in "${selected[@]}"; do
  [[ $listed == *" $name "* ]] || echo "FAIL $name: no such test in $tests" >>"$results"
done
grep -v '^PASS ' "$results"
cat "$build"/*.cpu 2>/dev/null | awk '{ s += $1 } END { printf "tests took %.0f s of cpu\n", s }'
passed=$(grep -c '^PASS ' "$results")
failed=$(grep -c '^FAIL ' "$results")
known=$(grep -c '^KNOWN FAIL ' "$results")
[[ $known -gt 0 ]] && echo "$known known failures, listed in dv/known_issues.txt"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
