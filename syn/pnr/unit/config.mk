# One unit of lmk_top laid out on its own, the unit named by LMK_UNIT (cgen, tbase, .. sched).

export DESIGN_NAME = lmk_$(LMK_UNIT)
export DESIGN_NICKNAME = lmk_$(LMK_UNIT)
export SYNTH_NETLIST_FILES ?= $(LMK_UNIT_NETLIST)

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export SDC_FILE = $(LMK_PNR_DIR)/unit/lmk_unit.sdc
export PDN_TCL = $(LMK_PNR_DIR)/unit/pdn.tcl

# BLOCK
# The top places the unit as a block, and its grid and the metal fill of the top pass over it. The
# unit therefore has no ring and no metal fill, and the core starts close to the edge. The units
# with SRAM macros keep 20 um, because with 4 um the record writer's pins next to a macro left the
# router 2,105 faults, most of them shorts.
LMK_MACRO_UNITS = rec loop bsync aid
ifneq ($(filter $(LMK_UNIT),$(LMK_MACRO_UNITS)),)
  export CORE_MARGIN = 20
endif
export CORE_MARGIN ?= 4
export USE_FILL = 0

# FLOORPLAN
# The SRAM macros are 700 to 785 um wide and take most of the area of the record writer, the loop,
# the bit synchronizer and the aiding intake. These units get a lower utilization, because at 50 % the macro placer
# took minutes to find room between the macros for the wires, and warned of too many still.
# The loop is filled to 40 % and the bit synchronizer to 50 % instead, because with TopMetal1
# (below) their wires cross the macros, and the smaller die shortens the clock tree, which sets the
# timing of their outputs.
ifeq ($(LMK_UNIT),loop)
  export CORE_UTILIZATION ?= 40
endif
ifeq ($(LMK_UNIT),bsync)
  export CORE_UTILIZATION ?= 50
endif
ifneq ($(filter $(LMK_UNIT),$(LMK_MACRO_UNITS)),)
  export CORE_UTILIZATION ?= 30
endif
export CORE_UTILIZATION ?= 50
export PLACE_DENSITY ?= 0.65
export MACRO_PLACE_HALO = 10 10

# ROUTING LAYERS
# The SRAM macros block Metal1 to Metal4, so that only Metal5, which runs across, passes over them.
# The clock trees of the loop and the bit synchronizer went round the macros and reached their
# registers up to 3 ns late, so these units also route on TopMetal1, which runs up and down. The
# aiding intake does too, because the core grid's Metal5 stripes left the supply pins of its
# 64-word macros unjoined, while the macro grid of a TopMetal1 unit joins them. The list
# (LMK_TOP_LAYER_UNITS) is in common.mk, because the top's grid reads it too.
ifneq ($(filter $(LMK_UNIT),$(LMK_TOP_LAYER_UNITS)),)
  export MAX_ROUTING_LAYER = TopMetal1
endif

# HOLD
# Paths into the bit synchronizer's macros lost up to 0.31 ns of hold slack between the estimate
# after global routing and the extracted wires, and no repair follows the detailed route, so its
# repair keeps 0.35 ns in hand. The record writer's FIFO macros lost the same way (one data pin at
# -0.002 ns at the fast corner), so it keeps the same margin.
LMK_HOLD_UNITS = bsync rec
ifneq ($(filter $(LMK_UNIT),$(LMK_HOLD_UNITS)),)
  export HOLD_SLACK_MARGIN = 0.35
endif

# SETUP
# The scheduler's reads of its context banks lost up to 0.29 ns of setup slack between the repair's
# estimate and the extracted wires, so its setup repair keeps 0.3 ns in hand. The bit synchronizer
# keeps the same margin, because the read address of its flop-built batch RAMs fans out over much
# of the die. With the margin, that path meets the slow corner by 0.21 ns.
LMK_SETUP_UNITS = sched bsync
ifneq ($(filter $(LMK_UNIT),$(LMK_SETUP_UNITS)),)
  export SETUP_SLACK_MARGIN = 0.3
endif

# CLOCK PIN
# The pin placer put the scheduler's clk_i in a corner of its die, so its clock tree reached the
# registers 1.9 ns to 2.0 ns after the clock, and an output whose register the tree reached late
# missed the output budget by 0.011 ns. Its clock pin is placed in the middle of an edge instead.
LMK_CLOCK_PIN_UNITS = sched
ifneq ($(filter $(LMK_UNIT),$(LMK_CLOCK_PIN_UNITS)),)
  export PRE_IO_PLACEMENT_TCL = $(LMK_PNR_DIR)/unit/clock_pin.tcl
endif

# ROUTER SEED
# The detailed route of the loop and of the bit synchronizer each stopped at one fault over an SRAM
# macro (a spacing fault on TopMetal1, a short on Metal5), where only Metal5 and TopMetal1 are free
# and the router found more nets than tracks, and stayed at it through its last rounds. These units
# route with a seed of their own, which changes the order of the router's searches.
LMK_SEED_UNITS = loop bsync
ifneq ($(filter $(LMK_UNIT),$(LMK_SEED_UNITS)),)
  export OR_SEED = 2
endif

# PINS
# The register file has over 5,000 ports, more than its edge takes on two layers, so its pins take
# four. With one layer a side on every track, the router left shorts between the pins.
LMK_PIN_UNITS = csr
ifneq ($(filter $(LMK_UNIT),$(LMK_PIN_UNITS)),)
  export IO_PLACER_H = Metal3 Metal5
  export IO_PLACER_V = Metal2 Metal4
endif
