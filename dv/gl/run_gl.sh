#!/usr/bin/env bash
# usage: dv/gl/run_gl.sh [netlist]
set -euo pipefail
cd "$(dirname "$0")/../.."

build=${BUILD:-build}
netlist=${1:-$build/syn/results/ihp-sg13g2/wtn/base/1_2_yosys.v}
libs=${PDK_ROOT:?PDK_ROOT must point at the process kits}/ihp-sg13g2/libs.ref
cells=$libs/sg13g2_stdcell/verilog
sram=$libs/sg13g2_sram/verilog
work=$build/gl
mkdir -p "$work"

fail() {
  echo "$1"
  echo "0 passed, 1 failed"
  exit 1
}

[[ -f $netlist ]] || fail "missing netlist $netlist, run make synth first"

# the core under test as a yosys netlist, since Icarus cannot read dv/cut's package
cut=$work/cut_top.v
stale=0
for source in $(cat dv/cut/cut.f); do
  [[ -f $cut && $cut -nt $source ]] || stale=1
done
if [[ $stale == 1 ]]; then
  yosys -q -l "$work/cut.log" -p "read_slang -f dv/cut/cut.f --top cut_top; hierarchy -top cut_top; \
    proc; flatten; opt_clean; write_verilog -noattr $cut" >/dev/null || fail "cut_top netlist failed, see $work/cut.log"
fi

# a model case is made again when its description, the model or the core under test changes
stale() {
  local target=$1 source
  shift
  [[ -f $target ]] || return 0
  for source in "$@" dv/model/*.py dv/cut/*.sv; do
    [[ $source -nt $target ]] && return 0
  done
  return 1
}

# the model cases, from the reference model, which reads the core under test's capture netlist
make -s build/cut/cut_capture.v >/dev/null || fail "core under test netlist for the model failed"
case_dir=$work/case
if stale "$case_dir/expect.txt" dv/gl/gl_slice.json; then
  python3 dv/model/gen_case.py dv/gl/gl_slice.json "$case_dir" >"$work/case.log" 2>&1 ||
    fail "model case failed, see $work/case.log"
fi

los_dir=$work/los_case
if stale "$los_dir/expect.txt" dv/gl/gl_los.json; then
  python3 dv/model/gen_case.py dv/gl/gl_los.json "$los_dir" >"$work/los_case.log" 2>&1 ||
    fail "LOS model case failed, see $work/los_case.log"
fi

phase_dir=$work/phase_case
if stale "$phase_dir/expect.txt" dv/gl/gl_phase.json; then
  python3 dv/model/gen_case.py dv/gl/gl_phase.json "$phase_dir" >"$work/phase_case.log" 2>&1 ||
    fail "staggered-shift model case failed, see $work/phase_case.log"
fi

tp_dir=$work/tp_case
if stale "$tp_dir/expect.txt" dv/gl/gl_tp.json; then
  python3 dv/model/gen_case.py dv/gl/gl_tp.json "$tp_dir" >"$work/tp_case.log" 2>&1 ||
    fail "test-point model case failed, see $work/tp_case.log"
fi

ate_dir=$work/ate_case
if stale "$ate_dir/ate_stream.txt" dv/gl/gl_ate.json; then
  python3 dv/model/gen_ate_case.py dv/gl/gl_ate.json "$ate_dir" >"$work/ate_case.log" 2>&1 ||
    fail "ATE model case failed, see $work/ate_case.log"
fi

# The cell models carry specify blocks with zero delays, so the netlist runs without them. The
# RAM macros run on the kit's functional model.
iverilog -g2012 -gno-specify -DFUNCTIONAL -o "$work/wtn_gl_tb.vvp" -s wtn_gl_tb \
  dv/gl/wtn_gl_tb.sv "$netlist" "$cut" "$cells/sg13g2_stdcell.v" "$cells/sg13g2_udp.v" \
  "$sram/RM_IHPSG13_1P_256x64_c2_bm_bist.v" "$sram/RM_IHPSG13_1P_core_behavioral_bm_bist.v" \
  >"$work/build.log" 2>&1 || {
  tail -n 20 "$work/build.log"
  fail "build failed"
}

if grep -Ei 'port .* (expects|got)|padding|pruning' "$work/build.log"; then
  fail "port width mismatch"
fi

vvp -n "$work/wtn_gl_tb.vvp" "+case=$case_dir" "+ate_case=$ate_dir" "+los_case=$los_dir" \
  "+phase_case=$phase_dir" "+tp_case=$tp_dir" | tee "$work/run.log"
grep -q '^[0-9]* passed, 0 failed$' "$work/run.log"
