# One unit of lmk_top laid out on its own, the unit named by LMK_UNIT (cgen, tbase, .. sched).

export DESIGN_NAME = lmk_$(LMK_UNIT)
export DESIGN_NICKNAME = lmk_$(LMK_UNIT)
export SYNTH_NETLIST_FILES ?= $(LMK_UNIT_NETLIST)

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export SDC_FILE = $(LMK_PNR_DIR)/unit/lmk_unit.sdc
export PDN_TCL = $(LMK_PNR_DIR)/pdn.tcl

# FLOORPLAN
# Units with SRAM macros place them first, with room around each for the pins and the grid.
export CORE_UTILIZATION ?= 50
export PLACE_DENSITY ?= 0.65
export MACRO_PLACE_HALO = 10 10
