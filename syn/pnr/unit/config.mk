# One unit of lmk_top laid out on its own, the unit named by LMK_UNIT (cgen, tbase, .. sched).

export DESIGN_NAME = lmk_$(LMK_UNIT)
export DESIGN_NICKNAME = lmk_$(LMK_UNIT)
export SYNTH_NETLIST_FILES ?= $(LMK_UNIT_NETLIST)

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export SDC_FILE = $(LMK_PNR_DIR)/unit/lmk_unit.sdc
export PDN_TCL = $(LMK_PNR_DIR)/pdn.tcl

# FLOORPLAN
# The SRAM macros are 700 to 785 um wide and take most of the area of the record writer, the loop
# and the bit synchronizer. These units get a lower utilization, because at 50 % the macro placer
# took minutes to find room between the macros for the wires, and warned of too many still.
LMK_MACRO_UNITS = rec loop bsync
ifneq ($(filter $(LMK_UNIT),$(LMK_MACRO_UNITS)),)
  export CORE_UTILIZATION ?= 30
endif
export CORE_UTILIZATION ?= 50
export PLACE_DENSITY ?= 0.65
export MACRO_PLACE_HALO = 10 10

# PINS
# The register file has over 5,000 ports, more than its edge takes on two layers, so its pins take
# four. With one layer a side on every track, the router left shorts between the pins.
LMK_PIN_UNITS = csr
ifneq ($(filter $(LMK_UNIT),$(LMK_PIN_UNITS)),)
  export IO_PLACER_H = Metal3 Metal5
  export IO_PLACER_V = Metal2 Metal4
endif
