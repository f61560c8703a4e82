# RAM macro placement for the 1740 x 1360.82 um die of syn/config.mk (core 20 to 1720, 20 to 1340.82).
# Every signal pin of RM_IHPSG13_1P_256x64 is on its lower edge, so each macro is turned to
# face the core: the two upper ones in R0 at the top edge, 40 um apart, and the third mirrored
# (MX, pins up) in the lower left corner.
set macros [lsort [lmap inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] getName] ne "RM_IHPSG13_1P_256x64_c2_bm_bist"} continue
  $inst getName
}]]
if {[llength $macros] != 3} {
  error "syn/macros.tcl expects 3 RAM macros, the netlist has [llength $macros]: $macros"
}
lassign $macros upper_left upper_right lower_left
place_macro -macro_name $upper_left -location {20.16 1213.38} -orientation R0
place_macro -macro_name $upper_right -location {845.28 1213.38} -orientation R0
place_macro -macro_name $lower_left -location {20.16 24.0} -orientation MX
foreach name $macros {
  set inst [[ord::get_db_block] findInst $name]
  set box [$inst getBBox]
  puts [format "macro %s %s at %.2f %.2f to %.2f %.2f" $name [$inst getOrient] \
    [expr {[$box xMin] / 1000.0}] [expr {[$box yMin] / 1000.0}] \
    [expr {[$box xMax] / 1000.0}] [expr {[$box yMax] / 1000.0}]]
}
