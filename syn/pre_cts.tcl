# Extra hold margin for the repairs after clock tree synthesis and global routing, removed
# again by syn/post_grt.tcl before detailed routing, so the routed design is checked against
# the SDC alone. Those repairs see estimated wiring, which gave the clock buffers two to three
# times the delay that extraction gives them after routing. The RAM macros' data pins, with a
# hold time of about 1 ns at the slow corner, then lost up to 1.07 ns of hold slack after
# routing, and the dom_si outputs against the dom_clk clocks up to 0.37 ns.
set macro_clock_pins [get_pins -of_objects [get_cells -hierarchical -filter "ref_name == RM_IHPSG13_1P_256x64_c2_bm_bist"] -filter "name == A_CLK"]
if {[llength $macro_clock_pins] != 3} {
  error "syn/pre_cts.tcl expects 3 RAM macro clock pins, found [llength $macro_clock_pins]"
}
set_clock_uncertainty -hold 1.0 $macro_clock_pins
# The shared generator runs on the mux output, about 1.4 ns of clock tree after the clk_sys
# flops that drive it. With 0.3 ns here the routed layout missed hold on its reset path by 0.06 ns.
set_clock_uncertainty -hold 0.45 [get_clocks clk_mux_sys]
set_clock_uncertainty -hold 0.3 [get_clocks clk_mux_tst]
