#!/usr/bin/env bash
# usage: syn/flow.sh [synth|pnr|timing|ORFS target...]
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
work=$(realpath -m "${BUILD:-$root/build}")/syn
mkdir -p "$work"
cd "$work"

orfs=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" NUM_CORES="${NUM_CORES:-4}")

stage=${1:-synth}
[[ $# -gt 0 ]] && shift

case $stage in
  pnr)
    exec "${orfs[@]}" route "$@"
    ;;
  timing)
    # setup and hold per corner on the latest stage database, or the one named
    database=${1:-}
    if [[ -z $database ]]; then
      for candidate in 6_final 5_route 4_cts 3_place 2_floorplan 1_synth; do
        if [[ -f results/ihp-sg13g2/wtn/base/$candidate.odb ]]; then
          database=$candidate
          break
        fi
      done
    fi
    cat >timing.tcl <<TCL
source \$::env(SCRIPTS_DIR)/load.tcl
load_design $database.odb $database.sdc
switch -glob $database {
  1_* {}
  5_route - 6_final {
    set_propagated_clock [all_clocks]
    define_process_corner -ext_model_index 0 X
    extract_parasitics -ext_model_file \$::env(RCX_RULES)
  }
  default {
    set_propagated_clock [all_clocks]
    estimate_parasitics -placement
  }
}
check_setup -verbose
foreach corner {slow fast} {
  foreach check {max_delay min_delay recovery removal} {
    puts "corner \$corner \$check"
    report_check_types -scenes \$corner -\$check -format slack_only
  }
  report_checks -scenes \$corner -path_delay max -group_path_count 3 -format full_clock_expanded
  report_checks -scenes \$corner -path_delay min -group_path_count 3 -format full_clock_expanded
  report_clock_latency -scenes \$corner
}
report_check_types -max_slew -max_capacitance -max_fanout -violators
TCL
    exec "${orfs[@]}" run RUN_SCRIPT="$work/timing.tcl" RUN_LOG_NAME_STEM="timing_$database"
    ;;
  *)
    exec "${orfs[@]}" "$stage" "$@"
    ;;
esac
