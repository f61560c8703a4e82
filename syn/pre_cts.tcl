# Extra hold margin for the repairs after clock tree synthesis and global routing, removed
# again by syn/post_grt.tcl before detailed routing, so the routed design is checked against
# the SDC alone. With the 0.3 ns repair margin of syn/config.mk alone, the routed layout
# missed hold at the RAM macros' data pins, whose hold time is 0.72 ns at the slow corner, by
# 0.19 ns (slow) and 0.08 ns (fast), and met fast-corner hold on clk_mux_sys with 0.00 ns.
set macro_clock_pins [get_pins -of_objects [get_cells -hierarchical -filter "ref_name == RM_IHPSG13_1P_256x64_c2_bm_bist"] -filter "name == A_CLK"]
if {[llength $macro_clock_pins] != 3} {
  error "syn/pre_cts.tcl expects 3 RAM macro clock pins, found [llength $macro_clock_pins]"
}
set_clock_uncertainty -hold 0.3 $macro_clock_pins
set_clock_uncertainty -hold 0.15 [get_clocks clk_mux_sys]
