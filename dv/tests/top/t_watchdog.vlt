`verilator_config
// the watchdog test forces the sequencer's shift counter, which Verilator counts as a second writer
lint_off -rule MULTIDRIVEN -file "*/wtn_seq.sv" -match "*shift_count*"
