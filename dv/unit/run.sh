#!/usr/bin/env bash
# Builds and runs one unit bench: dv/unit/run.sh UNIT [--build-only] [test ...]
# Tests come from dv/unit/UNIT/tests.txt; failures listed in dv/known_issues.txt
# are reported as known and do not fail the run.
set -u
cd "$(dirname "$0")/../.."
unit=$1
shift
rtl=${RTL_DIR:-rtl}
build="${BUILD:-build}/unit/$unit"
JOBS=${JOBS:-$(nproc)}
mkdir -p "$build"

# bench sources and the checkers bound into it
sources=("$rtl/wtn_pkg.sv" "$rtl/wtn_tables_pkg.sv" "$rtl"/wtn_*_if.sv dv/unit/wtn_unit_pkg.sv)
cflags=()
case $unit in
  occ)
    checkers=(wtn_occ_chk wtn_sync_chk)
    bench=(dv/unit/occ/occ_tb.sv)
    ;;
  seq)
    checkers=(wtn_seq_chk wtn_qch_chk wtn_xctl_chk)
    bench=(dv/unit/seq/seq_tb.sv)
    # the bench's c++ takes four times as long to build at -Os
    cflags=(-CFLAGS -O0)
    build_memory=3
    ;;
  misr)
    checkers=(wtn_misr_chk wtn_prpg_chk)
    bench=(dv/unit/misr/misr_tb.sv)
    ;;
  sync)
    checkers=(wtn_sync_chk)
    bench=(dv/unit/sync/sync_tb.sv)
    ;;
  tap)
    checkers=(wtn_tap_chk wtn_sync_chk wtn_acc_chk wtn_net_chk)
    bench=(dv/tb/wtn_tb_jtag_pkg.sv dv/unit/tap/tap_tb.sv)
    # the network tests make one c++ file that takes minutes at -Os
    cflags=(-CFLAGS -O0)
    build_memory=6
    ;;
  diag)
    checkers=(wtn_diag_chk)
    bench=(dv/unit/diag/diag_tb.sv)
    ;;
  gold)
    checkers=(wtn_gold_chk)
    bench=(dv/unit/gold/gold_otp_pkg.sv dv/unit/gold/gold_otp.sv dv/unit/gold/gold_tb.sv)
    ;;
  ate)
    checkers=(wtn_ate_chk wtn_dec_chk wtn_cmp_chk wtn_sync_chk)
    bench=(dv/unit/ate/ate_tb.sv)
    # x from an out-of-range select or an unassigned branch takes a random value per run
    cflags=(--x-assign unique)
    ;;
  *)
    echo "unknown unit $unit"
    exit 2
    ;;
esac
for checker in "${checkers[@]}"; do
  sources+=("$rtl/chk/$checker.sv")
done

# COVERAGE=1 counts lines, branches and cover points, one data file per test and seed
coverage=()
if [[ ${COVERAGE:-0} == 1 ]]; then
  coverage=(--coverage-line --coverage-user)
fi
mkdir -p "$build/cov"

# peak memory of the c++ build in gigabytes, measured with coverage counting
source scripts/memory_slots.sh
take_memory "${build_memory:-1}"

if ! verilator --binary -j "$JOBS" "${cflags[@]}" "${coverage[@]}" --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --timescale 1ps/1ps --top-module "${unit}_tb" -y "$rtl" -y "$rtl/chk" +libext+.sv \
    -Mdir "$build/obj" -o "${unit}_tb" "${sources[@]}" "${bench[@]}" >"$build/build.log" 2>&1; then
  tail -20 "$build/build.log"
  echo "build failed, see $build/build.log"
  exit 1
fi
release_memory
if [[ ${1:-} == --build-only ]]; then
  exit 0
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
  # source flops power up at random values, as they do in silicon with tck and clk_tst stopped
  if [[ $unit == sync || $unit == tap || $unit == ate ]]; then
    args+=(+verilator+rand+reset+2 +verilator+seed+"$seed")
  fi
  args+=(+verilator+coverage+file+"$build/cov/${name}_$seed.dat")
  rm -f "$build/cov/${name}_$seed.dat"
  timeout 600 "$build/obj/${unit}_tb" "${args[@]}" >"$log" 2>&1
  if grep -q "^PASS $name" "$log"; then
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
export unit build

# tests run side by side, JOBS at a time
results=$build/results.txt
listed=" $(awk '{print $1}' "dv/unit/$unit/tests.txt" | tr '\n' ' ') "
while read -r name seed; do
  if [[ ${#selected[@]} -eq 0 || " ${selected[*]} " == *" $name "* ]]; then
    echo "$name $seed"
  fi
done <"dv/unit/$unit/tests.txt" | xargs -r -d '\n' -n 1 -P "$JOBS" bash -c 'run_test $1' _ >"$results"
for name in "${selected[@]}"; do
  [[ $listed == *" $name "* ]] || echo "FAIL $name: no such test in dv/unit/$unit/tests.txt" >>"$results"
done
grep -v '^PASS ' "$results"
passed=$(grep -c '^PASS ' "$results")
failed=$(grep -c '^FAIL ' "$results")
known=$(grep -c '^KNOWN FAIL ' "$results")
[[ $known -gt 0 ]] && echo "$known known failures, listed in dv/known_issues.txt"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
