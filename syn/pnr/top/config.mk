# lmk_top from its routed units, each placed as a block, with the top's own registers between them.

export DESIGN_NAME = lmk_top
export DESIGN_NICKNAME = lmk_top
export SYNTH_NETLIST_FILES ?= $(LMK_TOP_NETLIST)

# BLOCKS
# The abstracts and timing models of the units (unit/config.mk) lie where the flow's block support
# looks for them, results/<platform>/lmk_top_<block>/base.
export BLOCKS = $(LMK_BLOCKS)

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export SDC_FILE = $(LMK_PNR_DIR)/top/lmk_top.sdc
export PDN_TCL = $(LMK_PNR_DIR)/top/pdn.tcl

# FLOORPLAN
# The channels between the blocks take the top's registers, the repair buffers of the long nets
# between units and the wires that the blocks' Metal1 to Metal5 leave no room for. The blocks are
# placed from their sizes (macros.tcl), which needs channels of 200 um at least, and 58 % gives
# them about 250 um.
export CORE_UTILIZATION ?= 58
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO ?= 25 25
export MACRO_PLACEMENT_TCL = $(LMK_PNR_DIR)/top/macros.tcl

# PLACEMENT
# With the timing- and routability-driven modes the top's global placement had not converged
# after 27 minutes, its overflow swinging as the modes reweighted the long nets between blocks.
# Without them it takes about 7 minutes. The repair after global routing is left out as well,
# because the repair at the clock tree already works on every path between blocks.
export GPL_TIMING_DRIVEN = 0
export GPL_ROUTABILITY_DRIVEN = 0
export SKIP_INCREMENTAL_REPAIR = 1

# ROUTING LAYERS
# The top routes up to TopMetal2. TopMetal1 and TopMetal2 cross the blocks that stop at Metal5,
# and the abstracts of the units that route on TopMetal1 (LMK_TOP_LAYER_UNITS) block it over them.
export MAX_ROUTING_LAYER = TopMetal2
