# Settings shared by every layout of the block on IHP SG13G2.

export PLATFORM = ihp-sg13g2

LMK_PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
LMK_SRAM_DIR := $(or $(PDK_ROOT),/opt/pdk)/ihp-sg13g2/libs.ref/sg13g2_sram

# MACROS
# The SRAM macros are those that the netlist instantiates, found once for all stages.
ifeq ($(origin LMK_MACROS),undefined)
  LMK_MACROS := $(sort $(shell grep -a -o 'RM_IHPSG13_[A-Za-z0-9_]*' $(SYNTH_NETLIST_FILES)))
endif
export LMK_MACROS
export ADDITIONAL_LEFS += $(foreach m,$(LMK_MACROS),$(LMK_SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_SLOW_LIBS += $(foreach m,$(LMK_MACROS),$(LMK_SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS += $(foreach m,$(LMK_MACROS),$(LMK_SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS += $(foreach m,$(LMK_MACROS),$(LMK_SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_GDS += $(foreach m,$(LMK_MACROS),$(LMK_SRAM_DIR)/gds/$(m).gds)

# CORNERS
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2
export TNS_END_PERCENT = 100

# TIMING BEFORE PLACEMENT
# The reset nets have no buffers until repair, so recovery and removal are left out of the
# floorplan and the global placement. Every later stage turns them on again, so that the repairs,
# the clock tree and the final report time the release of the reset.
export PRE_FLOORPLAN_TCL = $(LMK_PNR_DIR)/data_pins_only.tcl
export PRE_GLOBAL_PLACE_SKIP_IO_TCL = $(LMK_PNR_DIR)/data_pins_only.tcl
export PRE_GLOBAL_PLACE_TCL = $(LMK_PNR_DIR)/data_pins_only.tcl
export PRE_RESIZE_TCL = $(LMK_PNR_DIR)/all_checks.tcl
export PRE_DETAIL_PLACE_TCL = $(LMK_PNR_DIR)/all_checks.tcl
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(LMK_PNR_DIR)/all_checks.tcl
export PRE_CTS_TCL = $(LMK_PNR_DIR)/all_checks.tcl
export PRE_GLOBAL_ROUTE_TCL = $(LMK_PNR_DIR)/all_checks.tcl
export PRE_DETAIL_ROUTE_TCL = $(LMK_PNR_DIR)/all_checks.tcl
export PRE_FILLCELL_TCL = $(LMK_PNR_DIR)/all_checks.tcl
export PRE_FINAL_REPORT_TCL = $(LMK_PNR_DIR)/all_checks.tcl

# TOPMETAL1 UNITS
# These units route on TopMetal1 and bring their grid up on it (unit/config.mk, unit/pdn.tcl), and
# the top's grid reaches them from TopMetal2 (top/pdn.tcl).
export LMK_TOP_LAYER_UNITS = loop bsync aid

# FIGURES
export POST_FINAL_REPORT_TCL = $(LMK_PNR_DIR)/figures.tcl

# FILL
# Fill cells alone, because the decap cells break rule M1.b of the PDK's DRC deck. Metal fill meets
# the deck's density rules.
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
export USE_FILL = 1

export NUM_CORES ?= 4
