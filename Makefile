# watton-lbist build and checks
RTL_DIR ?= rtl
BUILD ?= build
export RTL_DIR BUILD

# COVERAGE=1 builds the testbenches with line, branch and cover-point counting
COVERAGE ?= 0
export COVERAGE

# verilator's c++ builds go through ccache where it is installed
OBJCACHE ?= $(shell command -v ccache)
export OBJCACHE

RTL_F := -F $(RTL_DIR)/wtn.f
CHK_F := -F $(RTL_DIR)/chk/wtn_chk.f

# units whose own tests pass and whose mutants run in ci
MUTANT_UNITS ?=

.PHONY: all ci lint elab test mutants tables synth pnr gl coverage formal
.PHONY: test-regs test-model test-cut test-unit test-unit-occ test-unit-seq test-unit-gold test-unit-misr
.PHONY: test-unit-sync test-unit-ate test-unit-diag test-unit-tap test-top faultcov test-ate-model test-top-random
.PHONY: test-mbist-model test-unit-mbist

all: lint elab test

# lint: verilator -Wall and slang on the shipped design, and with the bound checkers
lint:
	verilator --lint-only -Wall $(RTL_F) --top-module wtn_top
	verilator --lint-only -Wall $(RTL_F) $(CHK_F) --top-module wtn_top
	slang $(RTL_F) --top wtn_top
	slang $(RTL_F) $(CHK_F) --top wtn_top

# elab: yosys reads the whole design, flattened and as the layout flow reads it, see syn/elab*.ys
FLOW_READ := read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions
elab:
	mkdir -p $(BUILD)
	yosys -q -l $(BUILD)/elab.log -p 'read_slang $(RTL_F) --top wtn_top; script syn/elab.ys' >/dev/null
	yosys -q -l $(BUILD)/elab_hier.log -p '$(FLOW_READ) $(RTL_F) --top wtn_top; script syn/elab_hier.ys' >/dev/null
	@echo "elab: no unintended latch, loop, undriven or multiply driven net"

# suites of make test, run side by side by make ci
UNIT_TARGETS := test-unit-occ test-unit-seq test-unit-gold test-unit-misr test-unit-sync \
  test-unit-ate test-unit-diag test-unit-tap test-unit-mbist
TEST_TARGETS := test-regs test-model test-ate-model test-mbist-model test-cut faultcov $(UNIT_TARGETS) test-top

test: $(TEST_TARGETS)

test-regs:
	mkdir -p $(BUILD)/regs
	verilator --binary --timing --top-module wtn_regs_dump -Mdir $(BUILD)/regs -o wtn_regs_dump \
	  $(RTL_DIR)/wtn_pkg.sv $(RTL_DIR)/wtn_ctrl_if.sv $(RTL_DIR)/wtn_diag_if.sv $(RTL_DIR)/wtn_acc_regs.sv \
	  sw/wtn_regs_dump.sv >$(BUILD)/regs/build.log
	$(BUILD)/regs/wtn_regs_dump +out=$(BUILD)/regs/dump.txt >/dev/null
	gcc -std=c99 -O2 -Wall -Wextra -Werror -pedantic -Isw sw/test_regs.c -o $(BUILD)/regs/test_regs
	$(BUILD)/regs/test_regs $(BUILD)/regs/dump.txt

include dv/tests/cut_check/cut_check.mk

# kyupy's copy of the netlist, written once here, because model runs started side
# by side would each write it and could read another's half-written copy
CUT_PICKLE := $(CUT_BUILD)/cut_capture.pickle
$(CUT_PICKLE): $(CUT_NETLIST)
	python3 -c 'import sys; sys.path.insert(0, "dv/model"); import cut_kyupy; cut_kyupy.load_circuit()'
CUT_SCAN_PICKLE := $(CUT_BUILD)/cut_scan.pickle
$(CUT_SCAN_PICKLE): $(CUT_SCAN_NETLIST)
	python3 -c 'import sys; sys.path.insert(0, "dv/model"); import cut_kyupy; cut_kyupy.load_circuit(cut_kyupy.SCAN_NETLIST)'

test-model: $(CUT_PICKLE) $(CUT_SCAN_PICKLE)
	python3 dv/model/test_model.py

# ate decompressor, compactor and seed solver, and the encoding figure
test-ate-model: $(CUT_PICKLE)
	python3 dv/model/test_ate_model.py

# memory bist reference model: march sequences, fit rules, segments, compare edges and memory faults
test-mbist-model:
	python3 dv/model/test_mbist_model.py

test-cut: cut_check

# stuck-at, launch-on-capture and launch-on-shift transition coverage of the core under test
faultcov: $(CUT_PICKLE)
	dv/tests/faultcov/run.sh

test-unit: $(UNIT_TARGETS)

# the occ bench with the rtl on a 1 ps unit, then on the usual 1 ns unit, each with its own
# pass/fail line
test-unit-occ:
	dv/unit/run.sh occ; status=$$?; dv/unit/run.sh occ_ns && exit $$status

test-unit-seq:
	dv/unit/run.sh seq

test-unit-gold:
	dv/unit/run.sh gold

test-unit-misr:
	dv/unit/run.sh misr

test-unit-diag:
	dv/unit/run.sh diag

test-unit-sync:
	dv/unit/run.sh sync

test-unit-ate:
	dv/unit/run.sh ate

test-unit-tap:
	dv/unit/run.sh tap

test-unit-mbist:
	dv/unit/run.sh mbist

test-top: $(CUT_PICKLE) $(CUT_SCAN_PICKLE)
	dv/run_top.sh

# outside ci and run before every release: the 32-slice KEYON runs of dv/run_top.sh's RELEASE_TESTS
.PHONY: test-release
test-release: $(CUT_PICKLE) $(CUT_SCAN_PICKLE)
	dv/run_top.sh release

# more constrained-random top-level seeds than ci runs, e.g. make test-top-random SEEDS=200 ATE_SEEDS=20 LOS_SEEDS=40 TP_SEEDS=40 MBIST_SEEDS=40
SEEDS ?= 20
ATE_SEEDS ?= 8
LOS_SEEDS ?= 8
PHASE_SEEDS ?= 8
TP_SEEDS ?= 8
MBIST_SEEDS ?= 8
test-top-random: $(CUT_PICKLE) $(CUT_SCAN_PICKLE)
	RANDOM_SEEDS=$(SEEDS) RANDOM_ATE_SEEDS=$(ATE_SEEDS) RANDOM_LOS_SEEDS=$(LOS_SEEDS) RANDOM_PHASE_SEEDS=$(PHASE_SEEDS) RANDOM_TP_SEEDS=$(TP_SEEDS) RANDOM_MBIST_SEEDS=$(MBIST_SEEDS) dv/run_top.sh random

# line, branch and cover-point figures of the last test-top and test-unit runs
coverage:
	scripts/coverage.sh

# formal: sby proofs of the crossing wrappers and the tap, see dv/formal
formal:
	dv/formal/run.sh

# mutants: each row of dv/mutants/mutants.tsv on a copy of rtl/, against its test
mutants: $(CUT_PICKLE) $(CUT_SCAN_PICKLE)
	python3 scripts/mutants.py run $(MUTANT_UNITS)

# build-<test> and run-<test> split a test for the mutant runner
build-unit-%:
	dv/unit/run.sh $* --build-only
run-unit-%:
	dv/unit/run.sh $*
build-top:
	dv/run_top.sh --build-only
run-top-%: $(CUT_PICKLE) $(CUT_SCAN_PICKLE)
	dv/run_top.sh $*

# outside ci: ihp sg13g2 synthesis and layout, and the netlist started from x
synth:
	syn/flow.sh synth && python3 syn/check_clocks.py && syn/flow.sh timing 1_synth

# pnr ends with syn/check_pnr.py: routed, no DRC or antenna violation, setup and hold met
pnr:
	syn/flow.sh pnr
	syn/flow.sh timing 5_route
	python3 syn/check_pnr.py $(BUILD)

gl: synth $(CUT_NETLIST) $(CUT_SCAN_PICKLE)
	dv/gl/run_gl.sh
	dv/unit/sync/pulse_x.sh

# regenerates the constant tables (committed)
tables:
	python3 scripts/gen_tables.py

# ci runs the tests once, built with coverage, every suite at once and the
# mutants at a lower priority in the cores the others leave (scripts/ci.sh)
ci: export COVERAGE = 1
ci: $(CUT_PICKLE) $(CUT_SCAN_PICKLE)
	@bash scripts/ci.sh +mutants test-top formal $(filter-out test-top,$(TEST_TARGETS)) lint elab -- coverage
