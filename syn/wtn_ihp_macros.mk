# clock gates to sg13g2_slgcp_1 and arrays over 4,096 bits to RM_IHPSG13_1P_256x64 macros
export VERILOG_DEFINES += -DWTN_IHP_MACROS

export ADDITIONAL_LEFS += $(PLATFORM_DIR)/lef/RM_IHPSG13_1P_256x64_c2_bm_bist.lef
export ADDITIONAL_GDS += $(PLATFORM_DIR)/gds/RM_IHPSG13_1P_256x64_c2_bm_bist.gds
export ADDITIONAL_SLOW_LIBS += $(PLATFORM_DIR)/lib/RM_IHPSG13_1P_256x64_c2_bm_bist_slow_1p08V_125C.lib
export ADDITIONAL_TYP_LIBS += $(PLATFORM_DIR)/lib/RM_IHPSG13_1P_256x64_c2_bm_bist_typ_1p20V_25C.lib
export ADDITIONAL_FAST_LIBS += $(PLATFORM_DIR)/lib/RM_IHPSG13_1P_256x64_c2_bm_bist_fast_1p32V_m55C.lib
