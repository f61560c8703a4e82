# clock gates to sg13g2_slgcp_1 and arrays over 4,096 bits to RM_IHPSG13_1P_256x64 macros
export VERILOG_DEFINES += -DWTN_IHP_MACROS

export ADDITIONAL_LEFS += $(PLATFORM_DIR)/lef/RM_IHPSG13_1P_256x64_c2_bm_bist.lef
export ADDITIONAL_GDS += $(PLATFORM_DIR)/gds/RM_IHPSG13_1P_256x64_c2_bm_bist.gds

# The kit's macro Liberty files give A_DOUT a max_capacitance of "6.4e-14" in a library whose
# capacitance unit is 1 pF, which the resizer rejects (RSZ-0169: unreasonably small). syn/flow.sh
# writes copies with 0.064 pF (64 fF, the value meant in farads) into MACRO_LIB_DIR of the build
# folder and changes nothing else; the kit files are only read.
MACRO_LIB_DIR ?= $(CURDIR)/macro_libs
export ADDITIONAL_SLOW_LIBS += $(MACRO_LIB_DIR)/RM_IHPSG13_1P_256x64_c2_bm_bist_slow_1p08V_125C.lib
export ADDITIONAL_TYP_LIBS += $(MACRO_LIB_DIR)/RM_IHPSG13_1P_256x64_c2_bm_bist_typ_1p20V_25C.lib
export ADDITIONAL_FAST_LIBS += $(MACRO_LIB_DIR)/RM_IHPSG13_1P_256x64_c2_bm_bist_fast_1p32V_m55C.lib
