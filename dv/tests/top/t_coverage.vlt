`verilator_config
// coverage counts rtl/ only, so the core under test and the testbench carry no line or branch counters
coverage_off -file "*dv/cut/*"
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/tests/*"
