#!/usr/bin/env bash
# Runs wtn_sync_pulse and wtn_ate as netlists in Icarus from X: dv/unit/sync/pulse_x.sh
# Each is synthesized by yosys twice, to generic cells and to the IHP SG13G2 cells, and run
# with clk_tst running and parked through the power-up resets. Every net must be known after
# the resets.
set -u
cd "$(dirname "$0")/../../.."
build="${BUILD:-build}/unit/sync/x"
cells=${PDK_ROOT:?PDK_ROOT must point at the process kits}/ihp-sg13g2/libs.ref/sg13g2_stdcell
liberty=$cells/lib/sg13g2_stdcell_typ_1p20V_25C.lib
mkdir -p "$build"

pulse_sources="rtl/wtn_sync.sv rtl/wtn_sync_pulse.sv"
ate_sources="rtl/wtn_pkg.sv rtl/wtn_tables_pkg.sv rtl/wtn_ate_if.sv rtl/wtn_mask_if.sv rtl/wtn_occ_if.sv rtl/wtn_prpg_if.sv \
  rtl/wtn_sync.sv rtl/wtn_sync_pulse.sv rtl/wtn_sync_handshake.sv rtl/wtn_rst_sync.sv rtl/wtn_dec.sv \
  rtl/wtn_cmp.sv rtl/wtn_ate.sv dv/unit/sync/pulse_x_ate.sv"

passed=0
failed=0
for design in pulse ate; do
  if [[ $design == pulse ]]; then
    top=wtn_sync_pulse
    sources=$pulse_sources
  else
    top=pulse_x_ate
    sources=$ate_sources
  fi
  for mapping in generic ihp; do
    work=$build/${design}_$mapping
    mkdir -p "$work"
    map=""
    models=()
    if [[ $mapping == ihp ]]; then
      map="dfflibmap -liberty $liberty; abc -liberty $liberty; opt_clean;"
      models=(-gno-specify -DFUNCTIONAL "$cells/verilog/sg13g2_stdcell.v" "$cells/verilog/sg13g2_udp.v")
    fi
    if ! yosys -q -l "$work/synth.log" -p "read_slang $sources --top $top; synth -flatten -top $top; \
        $map opt_clean -purge; write_verilog -noattr $work/netlist.v" >/dev/null; then
      echo "FAIL $design $mapping: synthesis, see $work/synth.log"
      failed=$((failed + 1))
      continue
    fi

    # one check per flop output and output port of the netlist
    flops=$(python3 - "$work/netlist.v" "$work/known_nets.vh" <<'PY'
import re, sys
text = open(sys.argv[1]).read()
name = r'(\\\S+ (?:\[\d+\])?|[A-Za-z_]\w*(?: ?\[\d+\])?)'
nets = re.findall(r'^\s*output\s*(?:\[[^\]]*\]\s*)?([A-Za-z_]\w*)\s*;', text, re.M)
nets += re.findall(r'^\s*(?:if \(.*\) )?(?:else )?' + name + r'\s*<=', text, re.M)
for cell in re.findall(r'^\s*sg13g2_(?:df|sdf|dl)\w*\s+\S+\s*\((.*?)\);', text, re.M | re.S):
    nets += re.findall(r'\.Q\(' + name + r'\)', cell)
with open(sys.argv[2], 'w') as out:
    for net in dict.fromkeys(n.strip() for n in nets):
        # an escaped name ends at a space
        ref = net + ' ' if net.startswith('\\') and ' ' not in net else net
        label = net.replace('\\', '\\\\')
        out.write(f'    if (^(dut.{ref}) === 1\'bx) begin\n      unknown++;\n'
                  f'      if (show && unknown <= 8) $display("  unknown {label}");\n    end\n')
print(len(set(nets)))
PY
)

    if ! iverilog -g2012 "${models[@]}" -I "$work" -s "${design}_x_tb" -o "$work/tb.vvp" \
        dv/unit/sync/pulse_x_tb.sv "$work/netlist.v" >"$work/build.log" 2>&1; then
      tail -n 20 "$work/build.log"
      echo "FAIL $design $mapping: build, see $work/build.log"
      failed=$((failed + 1))
      continue
    fi
    for clock in running parked; do
      log=$work/$clock.log
      plusargs=()
      [[ $clock == parked ]] && plusargs=(+parked)
      timeout 300 vvp -n "$work/tb.vvp" "${plusargs[@]}" >"$log" 2>&1
      if grep -q "^PASS ${design}_x" "$log"; then
        passed=$((passed + 1))
        echo "PASS $design $mapping, clk_tst $clock: $flops flop outputs and ports known in $(grep -m1 'checks' "$log")"
      else
        failed=$((failed + 1))
        echo "FAIL $design $mapping, clk_tst $clock, see $log"
        grep -m 8 "error\|unknown" "$log"
      fi
    done
  done
done
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
