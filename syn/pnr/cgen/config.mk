# The code generator laid out on its own, for the gate-level run of a second unit in its own bench.

export DESIGN_NAME = lmk_cgen
export DESIGN_NICKNAME = lmk_cgen
export SYNTH_NETLIST_FILES ?= $(LMK_UNIT_NETLIST)

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export SDC_FILE = $(LMK_PNR_DIR)/lmk_unit.sdc
export PDN_TCL = $(LMK_PNR_DIR)/pdn_engine.tcl

# FLOORPLAN
export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.65
export CORE_MARGIN = 2
