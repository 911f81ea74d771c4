# Commands of the team's tools. Everything outside tools/ refers to these variables only.

# SIMULATOR
SIM_RUN := poppy sim --timescale 1ns/1ps
SIM_SEED_OPT = --seed $(1)
SIM_RANDOM_START = --two-state=random:$(1) --two-state-module lmk_top

# ELABORATION CHECK
ELAB_RUN := gatesyn lint --top lmk_top --rules chip --no-latches

# SYNTHESIS
SYNTH_RUN := gatesyn
SYNTH_SCRIPT := tools/synth.sh

TOOL_NAMES := poppy gatesyn

# EQUIVALENCE CHECK
EQUIV_SCRIPT := tools/eqcheck.sh
