# After global routing: antenna repair again with a 30 % ratio margin. The flow's own repair
# uses the plain ratio, and the last layout had 4 violations after detailed routing that it
# had not foreseen; the margin was the fix found then.
repair_antennas -ratio_margin 30 -iterations 5
check_antennas -report_file $::env(REPORTS_DIR)/grt_antennas_margin.log
