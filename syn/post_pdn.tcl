# The flow does not check the grid; this fails the pdn step on any supply pin of a placed
# instance (the RAM macros at this stage) or any grid shape that is not connected to the grid.
# Standard cells are not placed yet; the routed grid is checked again in syn/check_pnr.py.
foreach net {VDD VSS} {
  check_power_grid -net $net -floorplanning -error_file $::env(REPORTS_DIR)/pdn_check_$net.rpt
}
