# Flat flow: the whole of lmk_top from one netlist, with the SRAM macros.

export DESIGN_NAME = lmk_top
export DESIGN_NICKNAME = lmk_top_flat
export SYNTH_NETLIST_FILES ?= $(LMK_NETLIST)

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export SDC_FILE = $(LMK_PNR_DIR)/lmk_top.sdc
export PDN_TCL = $(LMK_PNR_DIR)/pdn.tcl

# FLOORPLAN
export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 20 20
