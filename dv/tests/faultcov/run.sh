#!/bin/sh
# Prints the fault coverage of the core under test over a key-on session.
# Arguments go to dv/model/wtn_faultsim.py (for example --unobserved cells).
set -e
cd "$(dirname "$0")/../../.."

build=${CUT_BUILD:-build/cut}
netlist=$build/cut_capture.v
sources="dv/model/synth_cut.ys dv/cut/cut_capture.sv $(cat dv/cut/cut.f)"
stale=1
if [ -f "$netlist" ]; then
  stale=0
  for source in $sources; do
    if [ "$source" -nt "$netlist" ]; then
      stale=1
    fi
  done
fi
if [ "$stale" = 1 ]; then
  mkdir -p "$build"
  yosys -q -l "$build/synth.log" -p "script dv/model/synth_cut.ys; write_verilog -noattr -noexpr $netlist"
fi

exec python3 dv/model/wtn_faultsim.py "$@"
