# Hardened flow, second part: lmk_top around twelve copies of the engine macro, with the SRAM
# macros. The engine's abstract, timing models and GDS come from the first part (engine/config.mk).

export DESIGN_NAME = lmk_top
export DESIGN_NICKNAME = lmk_top_hard
export SYNTH_NETLIST_FILES ?= $(LMK_NETLIST)

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export ADDITIONAL_LEFS += $(LMK_ENGINE_DIR)/lmk_corr.lef
export ADDITIONAL_SLOW_LIBS += $(LMK_ENGINE_DIR)/lmk_corr_slow.lib
export ADDITIONAL_FAST_LIBS += $(LMK_ENGINE_DIR)/lmk_corr_fast.lib
export ADDITIONAL_GDS += $(LMK_ENGINE_DIR)/6_final.gds

export SDC_FILE = $(LMK_PNR_DIR)/lmk_top.sdc
export PDN_TCL = $(LMK_PNR_DIR)/pdn.tcl

# FLOORPLAN
export CORE_UTILIZATION = 55
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 20 20
