#!/usr/bin/env bash
# usage: syn/flow.sh [synth|pnr|timing|ORFS target...]
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
caller=$PWD
work=$(realpath -m "${BUILD:-$root/build}")/syn
mkdir -p "$work"
cd "$work"

# RAM macro Liberty files with the max_capacitance of A_DOUT in the library's unit, see
# syn/wtn_ihp_macros.mk
macro_libs=$work/macro_libs
mkdir -p "$macro_libs"
for corner in slow_1p08V_125C typ_1p20V_25C fast_1p32V_m55C; do
  name=RM_IHPSG13_1P_256x64_c2_bm_bist_$corner.lib
  sed 's/max_capacitance  *: *"6\.4e-14" *;/max_capacitance : 0.064 ;/' \
    "$FLOW_HOME/platforms/ihp-sg13g2/lib/$name" >"$macro_libs/$name.tmp"
  if ! grep -q 'max_capacitance : 0.064 ;' "$macro_libs/$name.tmp"; then
    echo "flow.sh: no A_DOUT max_capacitance to correct in $name" >&2
    exit 1
  fi
  if cmp -s "$macro_libs/$name.tmp" "$macro_libs/$name"; then
    rm "$macro_libs/$name.tmp"
  else
    mv "$macro_libs/$name.tmp" "$macro_libs/$name"
  fi
done

orfs=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" NUM_CORES="${NUM_CORES:-4}"
  MACRO_LIB_DIR="$macro_libs")

stage=${1:-synth}
[[ $# -gt 0 ]] && shift

case $stage in
  pnr)
    exec "${orfs[@]}" route "$@"
    ;;
  timing)
    # setup and hold per corner on the latest stage database, or the one named, with the
    # constraints saved with it or the SDC file named second
    database=${1:-}
    sdc=${2:-}
    if [[ -z $database ]]; then
      for candidate in 6_final 5_route 4_cts 3_place 2_floorplan 1_synth; do
        if [[ -f results/ihp-sg13g2/wtn/base/$candidate.odb ]]; then
          database=$candidate
          break
        fi
      done
    fi
    if [[ -n $sdc ]]; then
      sdc=$(realpath -m --relative-to=results/ihp-sg13g2/wtn/base "$(cd "$caller" && realpath -m "$sdc")")
    else
      sdc=$database.sdc
    fi
    cat >timing.tcl <<TCL
source \$::env(SCRIPTS_DIR)/load.tcl
load_design $database.odb $sdc
puts "constraints $sdc"
switch -glob $database {
  1_* {}
  5_route - 6_final {
    set_propagated_clock [all_clocks]
    # extract_parasitics fills the database only: STA times the routed wires once the
    # extraction is written out and read back, as the flow's own final report does
    define_process_corner -ext_model_index 0 X
    extract_parasitics -ext_model_file \$::env(RCX_RULES)
    write_spef \$::env(RESULTS_DIR)/$database.spef
    read_spef \$::env(RESULTS_DIR)/$database.spef
    # drivers of a net with a load whose wiring STA does not have
    sta::redirect_string_begin
    report_parasitic_annotation -report_unannotated
    set annotation [sta::redirect_string_end]
    set unannotated 0
    foreach line [split \$annotation "\n"] {
      set name [string trim \$line]
      if {\$name eq "" || [string match "Found *" \$name]} continue
      set pins [get_pins -quiet \$name]
      if {[llength \$pins]} {
        set net [get_nets -quiet -of_objects \$pins]
      } else {
        set net [get_nets -quiet \$name]
      }
      if {[llength \$net] == 0 || \$net eq "NULL"} continue
      set ends [expr {[llength [get_pins -quiet -of_objects \$net]] + [llength [get_ports -quiet -of_objects \$net]]}]
      if {\$ends >= 2} {
        incr unannotated
        if {\$unannotated <= 20} { puts "unannotated driver \$name" }
      }
    }
    puts "check unannotated drivers \$unannotated"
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
switch -glob $database {
  5_route - 6_final {
    # nets with two or more pins and no routed wire, and antennas on the routed wires
    set unrouted 0
    foreach net [[ord::get_db_block] getNets] {
      if {[\$net isSpecial] || [\$net getSigType] in {POWER GROUND}} continue
      if {[llength [\$net getITerms]] + [llength [\$net getBTerms]] < 2} continue
      if {[\$net getWire] eq "NULL"} {
        incr unrouted
        if {\$unrouted <= 20} { puts "unrouted net [\$net getName]" }
      }
    }
    puts "check unrouted nets \$unrouted"
    report_design_area
    puts "instances [llength [[ord::get_db_block] getInsts]]"
    puts "check antenna violating nets [check_antennas -report_file \$::env(REPORTS_DIR)/timing_antennas.log]"
  }
}
puts "check timing report complete"
TCL
    exec "${orfs[@]}" run RUN_SCRIPT="$work/timing.tcl" RUN_LOG_NAME_STEM="timing_$database"
    ;;
  *)
    exec "${orfs[@]}" "$stage" "$@"
    ;;
esac
