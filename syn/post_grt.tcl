# Antennas are repaired again after global routing with a 30 % ratio margin, because the
# flow's own repair at the plain ratio can leave violations that show only after detailed
# routing.
repair_antennas -ratio_margin 30 -iterations 5
check_antennas -report_file $::env(REPORTS_DIR)/grt_antennas_margin.log

# the repair margins of syn/pre_cts.tcl end here
set_clock_uncertainty -hold 0 [get_pins -of_objects [get_cells -hierarchical -filter "ref_name == RM_IHPSG13_1P_256x64_c2_bm_bist"] -filter "name == A_CLK"]
set_clock_uncertainty -hold 0 [get_clocks {clk_mux_sys clk_mux_tst}]
