#!/usr/bin/env bash
# usage: dv/gl/run_gl.sh [netlist]
set -euo pipefail
cd "$(dirname "$0")/../.."

build=${BUILD:-build}
netlist=${1:-$build/syn/results/ihp-sg13g2/wtn/base/1_2_yosys.v}
cells=${PDK_ROOT:?PDK_ROOT must point at the process kits}/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
work=$build/gl
mkdir -p "$work"

if [[ ! -f $netlist ]]; then
  echo "missing netlist $netlist, run make synth first"
  echo "0 passed, 1 failed"
  exit 1
fi

# the cell models carry specify blocks with zero delays, so the netlist runs without them
iverilog -g2012 -gno-specify -o "$work/wtn_gl_tb.vvp" -s wtn_gl_tb \
  dv/gl/wtn_gl_tb.sv "$netlist" "$cells/sg13g2_stdcell.v" "$cells/sg13g2_udp.v" \
  >"$work/build.log" 2>&1 || {
  tail -n 20 "$work/build.log"
  echo "0 passed, 1 failed"
  exit 1
}

if grep -Ei 'port .* (expects|got)|padding|pruning' "$work/build.log"; then
  echo "0 passed, 1 failed"
  exit 1
fi

vvp -n "$work/wtn_gl_tb.vvp" | tee "$work/run.log"
grep -q '^[0-9]* passed, 0 failed$' "$work/run.log"
