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

# Synthesis reads a copy of the typical library held at its 50k wire-load model. abc buffers
# and sizes against the model that the library picks by logic area, and this block's logic lies
# near 317,520 um2, where the 100k model begins. That model puts about three times the wire
# capacitance on every net, and under it abc buffered nearly every net with two or more loads.
# The layout corners read the kit's own files.
SYNTH_LIB_DIR ?= $(CURDIR)/synth_libs
SYNTH_STDCELL_LIB = $(SYNTH_LIB_DIR)/sg13g2_stdcell_typ_1p20V_25C.lib
export LIB_FILES = $(SYNTH_STDCELL_LIB) $(ADDITIONAL_TYP_LIBS)

$(SYNTH_STDCELL_LIB): $(FLOW_HOME)/platforms/$(PLATFORM)/lib/sg13g2_stdcell_typ_1p20V_25C.lib
	mkdir -p $(@D)
	sed -e '/default_wire_load_selection/d' \
	  -e 's/default_wire_load : "1k";/default_wire_load : "50k";/' $< >$@.tmp
	if grep -q default_wire_load_selection $@.tmp || ! grep -q 'default_wire_load : "50k";' $@.tmp; then \
	  echo "config.mk: no wire-load setting to change in $<" >&2; exit 1; fi
	mv $@.tmp $@

# Yosys names each dom_clk bit after the output wire of its wtn_clk_or wrapper, and the flow's
# insbuf pass then puts a buffer between that clock cell and the port. Without insbuf the netlist
# joins them by an assign, and no cell sits on a clock path that the RTL does not place.
export SYNTH_INSBUF = 0

# corners
export CORNERS = slow fast

# floorplan
# A fixed 1740 x 1360.82 um die with the core 20 um inside it, room for the platform's power ring
# (4.5 um offset, two 5 um rings 2 um apart, 16.5 um in all). The three 784.48 x 118.78 um
# RAM macros sit at the core edges with their pins (all on the lower edge, Metal2) facing the
# core: two side by side along the top, one mirrored in the lower left corner (syn/macros.tcl).
# With memory BIST the synthesized cells take 1.00 mm2, against 0.83 mm2 for the block that
# routed on the 1100 um die. The die is 69 rows of 3.78 um taller than that one, which gives the
# cells about the same share of the free core as before and keeps the upper macros on a row.
export DIE_AREA = 0 0 1740 1360.82
export CORE_AREA = 20 20 1720 1340.82
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/macros.tcl
# The halo is also the distance syn/tapcell.tcl cuts the rows back from each macro, so the
# cells keep clear of the macro pins; 20 um is well above the 14 um under which a row beside a
# macro is too short to be useful.
export MACRO_PLACE_HALO = 20 20
export TAPCELL_TCL = $(SYN_DIR)/tapcell.tcl
# no pins above the top macros or below the lower one: nothing can route across a macro there
export PLACE_PINS_ARGS = -exclude top:* -exclude bottom:0-850

# power grid: the platform grid, and Metal5 stripes joining the macro pins to it
export PDN_TCL = $(SYN_DIR)/pdn.tcl
export POST_PDN_TCL = $(SYN_DIR)/post_pdn.tcl

# placement
# The cells fill about a third of their band, so they can spread: at 0.60 they were packed
# into clusters whose Metal2 pin access detailed routing could not clear.
export PLACE_DENSITY = 0.45
# The platform places cells side by side with no gap. The detailed-routing violations that
# stayed after two passes were Metal2 spacing faults and shorts between signal nets, spread
# evenly over the cell area, not at the macros. A gap of one site on each side of every cell
# in detailed placement, two in global placement, gives the pin access more room.
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 2
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1

# global routing: per-layer resources, see syn/fastroute.tcl
export FASTROUTE_TCL = $(SYN_DIR)/fastroute.tcl

# timing repair
# syn/pre_cts.tcl adds hold margin at the RAM macros and on clk_mux_sys for the repairs
# before detailed routing, and syn/post_grt.tcl repairs once more and takes it away again
export PRE_CTS_TCL = $(SYN_DIR)/pre_cts.tcl
export TNS_END_PERCENT = 100
# The repairs see estimated wiring. Timed on the extracted wiring after routing, a layout
# of this block had up to 0.25 ns less hold slack and up to 0.20 ns less setup slack than
# the estimate after global routing gave, so both repairs keep 0.3 ns.
export HOLD_SLACK_MARGIN = 0.3
export SETUP_SLACK_MARGIN = 0.3

# antennas
# The repair after global routing at the plain ratio can leave violations that show only after
# detailed routing, so syn/post_grt.tcl repeats it with a 30 % ratio margin.
export POST_GLOBAL_ROUTE_TCL = $(SYN_DIR)/post_grt.tcl
