# Commands of the layout and its gate-level run.

# ROUTER
# The stock flow of OpenROAD-flow-scripts, run by laypnr.
PNR_FLOW_HOME ?= $(or $(FLOW_HOME),/opt/orfs/flow)
PNR_RUN := make -f $(PNR_FLOW_HOME)/Makefile OPENROAD_EXE=$(shell command -v laypnr)

# GATE-LEVEL SIMULATION
# The kit's cell models run without their specify blocks.
GATE_SIM_THREADS ?= 2
GATE_SIM_OPTS := -nospecify --threads $(GATE_SIM_THREADS) --build-threads $(GATE_SIM_THREADS)

# SUPPLY CHECK OF A BLOCK
# laypnr's connectivity check of a supply net takes a part that holds a pin of the net as fed, as
# in a block whose parent feeds each of its supply pins (syn/pnr/figures.tcl).
export PNR_BLOCK_SUPPLY_OPTIONS := -fed_at_ports
