# Hardened flow, first part: one correlator engine as a macro, placed twelve times by the top.
# The engine takes no parameter that changes its logic, so one layout serves every copy.

export DESIGN_NAME = lmk_corr
export DESIGN_NICKNAME = lmk_corr
export SYNTH_NETLIST_FILES ?= $(LMK_ENGINE_NETLIST)

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export SDC_FILE = $(LMK_PNR_DIR)/lmk_corr.sdc
export PDN_TCL = $(LMK_PNR_DIR)/pdn_engine.tcl

# FLOORPLAN
# No ring, so the core starts close to the edge.
export CORE_UTILIZATION = 55
export PLACE_DENSITY = 0.65
export CORE_MARGIN = 2

# No metal fill in the macro: its fill would reach the top's TopMetal stripes, and the abstract
# would block them. The top fills the metal layers.
export USE_FILL = 0
