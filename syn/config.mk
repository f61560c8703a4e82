SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
RTL_DIR := $(abspath $(SYN_DIR)/../rtl)

export DESIGN_NAME = wtn_top
export DESIGN_NICKNAME = wtn
export PLATFORM = ihp-sg13g2

export VERILOG_FILES = $(addprefix $(RTL_DIR)/,$(shell grep -v '^\s*\(#\|//\|$$\)' $(RTL_DIR)/wtn.f))
export SDC_FILE = $(SYN_DIR)/constraint.sdc

# clock gates to sg13g2_slgcp_1, capture-buffer RAM macros once they are instantiated
include $(SYN_DIR)/wtn_ihp_macros.mk

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ABC_CLOCK_PERIOD_IN_PS = 15625

# corners
export CORNERS = slow fast

# floorplan and placement
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60

# timing repair
export TNS_END_PERCENT = 100
# routed wiring took 0.23 ns of hold slack off the clock-mux paths after
# repair had met a 0.2 ns margin, and the flow repairs hold before routing only
export HOLD_SLACK_MARGIN = 0.3
