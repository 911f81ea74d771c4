# Commands of the layout and its gate-level run.

# ROUTER
# The stock flow of OpenROAD-flow-scripts, run by laypnr.
PNR_FLOW_HOME ?= $(or $(FLOW_HOME),/opt/orfs/flow)
PNR_RUN := make -f $(PNR_FLOW_HOME)/Makefile OPENROAD_EXE=$(shell command -v laypnr)

# SYNTHESIS AROUND THE HARDENED ENGINE
# lmk_top with lmk_corr as a black box, timed by the engine's own Liberty model.
# Arguments: the engine's slow Liberty model, the netlist to write.
PNR_PDK_REF := $(or $(PDK_ROOT),/opt/pdk)/ihp-sg13g2/libs.ref
PNR_SRAM_MACROS = $(sort $(shell grep -h -o 'RM_IHPSG13_[A-Za-z0-9_]*' rtl/common/lmk_ram_sp.sv rtl/common/lmk_ram_tp.sv))
PNR_SYNTH_AROUND_ENGINE = gatesyn --top lmk_top --threads 4 --same-polarity \
  --lib $(PNR_PDK_REF)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
  $(foreach m,$(PNR_SRAM_MACROS),--lib $(PNR_PDK_REF)/sg13g2_sram/lib/$(m)_slow_1p08V_125C.lib) \
  --lib $(1) \
  --lef $(PNR_PDK_REF)/sg13g2_stdcell/lef/sg13g2_tech.lef \
  --lef $(PNR_PDK_REF)/sg13g2_stdcell/lef/sg13g2_stdcell.lef \
  $(foreach m,$(PNR_SRAM_MACROS),--lef $(PNR_PDK_REF)/sg13g2_sram/lef/$(m).lef) \
  --blackbox lmk_corr \
  $(foreach c,sg13g2_sighold sg13g2_lgcp_1 sg13g2_slgcp_1 sg13g2_dfrbp_2,--dont-use $(c)) \
  -D LMK_SRAM_MACROS --sdc syn/lmk_top.sdc -o $(2) -f rtl/lmk_top.f

# GATE-LEVEL SIMULATION
# The kit's cell models run without their specify blocks.
GATE_SIM_OPTS := -nospecify
