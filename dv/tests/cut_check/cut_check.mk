# CUT_BUILD=<folder> builds the netlists and the check elsewhere, for a run on a changed core
CUT_BUILD ?= build/cut
export CUT_BUILD
CUT_RTL := $(shell cat dv/cut/cut.f)
CUT_NETLIST := $(CUT_BUILD)/cut_capture.v
CUT_SCAN_NETLIST := $(CUT_BUILD)/cut_scan.v
CUT_CHECK_SIM := $(CUT_BUILD)/cut_check/obj/cut_check_tb
CUT_CHECK_SEED ?= 1

$(CUT_NETLIST): $(CUT_RTL) dv/cut/cut_capture.sv dv/model/synth_cut.ys
	mkdir -p $(CUT_BUILD)
	yosys -q -l $(CUT_BUILD)/synth.log -p 'script dv/model/synth_cut.ys; write_verilog -noattr -noexpr $@'

# the same core with dom_se as an input, for the launch shift of launch-on-shift
$(CUT_SCAN_NETLIST): $(CUT_RTL) dv/cut/cut_scan.sv dv/model/synth_cut_scan.ys
	mkdir -p $(CUT_BUILD)
	yosys -q -l $(CUT_BUILD)/synth_scan.log -p 'script dv/model/synth_cut_scan.ys; write_verilog -noattr -noexpr $@'

$(CUT_CHECK_SIM): $(CUT_RTL) dv/cut/cut_hold_check.sv dv/cut/cut_bind.sv dv/tests/cut_check/cut_check_tb.sv
	mkdir -p $(CUT_BUILD)/cut_check/obj
	verilator --binary --timing --assert -O3 -j 0 -Wno-fatal -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM \
	  -f dv/cut/cut.f dv/cut/cut_hold_check.sv dv/cut/cut_bind.sv dv/tests/cut_check/cut_check_tb.sv \
	  --top-module cut_check_tb -Mdir $(CUT_BUILD)/cut_check/obj -o cut_check_tb

# the rtl against kyupy on the capture netlist, then the integration rules on both netlists
.PHONY: cut_check
cut_check: $(CUT_NETLIST) $(CUT_SCAN_NETLIST) $(CUT_CHECK_SIM)
	python3 dv/tests/cut_check/cut_check.py --seed $(CUT_CHECK_SEED)
	python3 dv/tests/cut_check/netlist_check.py
