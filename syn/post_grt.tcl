# Antennas are repaired again after global routing with a 30 % ratio margin, because the
# flow's own repair at the plain ratio can leave violations that show only after detailed
# routing.
repair_antennas -ratio_margin 30 -iterations 5

# The flow repairs timing before its antenna repair and the incremental routes, whose diodes,
# jumpers and rerouted nets it then no longer sees. Setup and hold are repaired once more on
# the wiring as it now is, with the same margins, and the cells that moved are legalized and
# their nets routed again.
estimate_parasitics -global_routing
repair_timing_helper
global_route -start_incremental
detailed_placement
global_route -end_incremental
repair_antennas -ratio_margin 30 -iterations 5
check_antennas -report_file $::env(REPORTS_DIR)/grt_antennas_margin.log

# the repair margins of syn/pre_cts.tcl end here
set_clock_uncertainty -hold 0 [get_pins -of_objects [get_cells -hierarchical -filter "ref_name == RM_IHPSG13_1P_256x64_c2_bm_bist"] -filter "name == A_CLK"]
set_clock_uncertainty -hold 0 [get_clocks clk_mux_sys]
