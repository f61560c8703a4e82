# Antennas are repaired again after global routing with a 30 % ratio margin, because the
# flow's own repair at the plain ratio can leave violations that show only after detailed
# routing.
repair_antennas -ratio_margin 30 -iterations 5
check_antennas -report_file $::env(REPORTS_DIR)/grt_antennas_margin.log
