#!/usr/bin/env bash
# usage: dv/gl/run_gl.sh [netlist | --rtl]
# --rtl runs the same bench in Verilator on the RTL of RTL_DIR. TRACE=1 writes a trace of the
# signature, generator and scan-out registers after every clk_sys edge to gl_trace.txt, and
# TRACE_FLOPS=<from>:<to> adds every flop of the netlist between those times in ns.
set -euo pipefail
cd "$(dirname "$0")/../.."

build=${BUILD:-build}
netlist=${1:-$build/syn/results/ihp-sg13g2/wtn/base/1_2_yosys.v}
rtl=0
[[ $netlist == --rtl ]] && rtl=1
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

[[ $rtl == 1 || -f $netlist ]] || fail "missing netlist $netlist, run make synth first"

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
cut_build=${CUT_BUILD:-build/cut}
make -s "$cut_build/cut_capture.pickle" "$cut_build/cut_scan.pickle" >/dev/null ||
  fail "core under test netlist for the model failed"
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

mbist_dir=$work/mbist_case
if stale "$mbist_dir/mbist.txt" dv/gl/gl_mbist.json; then
  python3 dv/model/gen_mbist_case.py dv/gl/gl_mbist.json "$mbist_dir" >"$work/mbist_case.log" 2>&1 ||
    fail "memory BIST model case failed, see $work/mbist_case.log"
fi

# optional trace
run=$work
[[ $rtl == 1 ]] && run=$work/rtl
mkdir -p "$run"
defines=()
[[ $rtl == 1 ]] && defines+=(WTN_GL_RTL)
trace_args=()
if [[ ${TRACE:-0} == 1 || -n ${TRACE_FLOPS:-} ]]; then
  if [[ $rtl == 1 ]]; then
    python3 dv/gl/gl_trace.py "$run/gl_trace.svh" || fail "trace nets failed"
  elif [[ -n ${TRACE_FLOPS:-} ]]; then
    python3 dv/gl/gl_trace.py --netlist "$netlist" --flops "$run/gl_trace_flops.txt" "$run/gl_trace.svh" ||
      fail "trace nets failed"
    defines+=(WTN_GL_TRACE_FLOPS)
    trace_args+=("+trace_from=${TRACE_FLOPS%%:*}" "+trace_to=${TRACE_FLOPS##*:}")
  else
    python3 dv/gl/gl_trace.py --netlist "$netlist" "$run/gl_trace.svh" || fail "trace nets failed"
  fi
  defines+=(WTN_GL_TRACE)
  trace_args+=("+trace=$run/gl_trace.txt")
fi
case_args=("+case=$case_dir" "+ate_case=$ate_dir" "+los_case=$los_dir" "+phase_case=$phase_dir" "+tp_case=$tp_dir"
  "+mbist_case=$mbist_dir")

if [[ $rtl == 1 ]]; then
  rtl_list=${RTL_DIR:-rtl}/wtn.f
  verilator --binary --timing -O2 -j "${JOBS:-2}" --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
    --top-module wtn_gl_tb -Mdir "$run/obj" -o wtn_gl_tb "${defines[@]/#/+define+}" "+incdir+$run" \
    -F "$rtl_list" -f dv/cut/cut.f dv/gl/wtn_gl_mem.sv dv/gl/wtn_gl_tb.sv >"$run/build.log" 2>&1 || {
    tail -n 20 "$run/build.log"
    fail "build failed"
  }
  "$run/obj/wtn_gl_tb" "${case_args[@]}" "${trace_args[@]}" | tee "$run/run.log"
  grep -q '^[0-9]* passed, 0 failed$' "$run/run.log"
  exit
fi

# The cell models carry specify blocks with zero delays, so the netlist runs without them. The
# RAM macros run on the kit's functional model.
iverilog -g2012 -gno-specify -DFUNCTIONAL "${defines[@]/#/-D}" "-I$run" -o "$run/wtn_gl_tb.vvp" -s wtn_gl_tb \
  dv/gl/wtn_gl_tb.sv dv/gl/wtn_gl_mem.sv "$netlist" "$cut" "$cells/sg13g2_stdcell.v" "$cells/sg13g2_udp.v" \
  "$sram/RM_IHPSG13_1P_256x64_c2_bm_bist.v" "$sram/RM_IHPSG13_1P_core_behavioral_bm_bist.v" \
  >"$run/build.log" 2>&1 || {
  tail -n 20 "$run/build.log"
  fail "build failed"
}

if grep -Ei 'port .* (expects|got)|padding|pruning' "$run/build.log"; then
  fail "port width mismatch"
fi

vvp -n "$run/wtn_gl_tb.vvp" "${case_args[@]}" "${trace_args[@]}" | tee "$run/run.log"
grep -q '^[0-9]* passed, 0 failed$' "$run/run.log"
