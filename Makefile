# Limerick-GNSS build and test targets.

include tools/tools.mk

PKG_F    := rtl/lmk_pkg.f
TOP_F    := rtl/lmk_top.f
WAIVERS  := rtl/lint/waivers.vlt
PYTHON   ?= python3
SEED     ?= 1
MUTANT_UNITS ?=

.PHONY: all lint test test-one elab mutants coverage formal synth print-tools clean

all: lint test elab

lint:
	verilator --lint-only -Wall --top-module lmk_top $(WAIVERS) -f $(TOP_F)
	slang --top lmk_top -f $(TOP_F) --quiet

test:
	$(PYTHON) scripts/run_tests.py --sim-run "$(SIM_RUN)" --sim-random-start "$(call SIM_RANDOM_START,SEED)"

test-one:
	$(PYTHON) scripts/run_tests.py --only $(TEST) --sim-run "$(SIM_RUN)" --sim-random-start "$(call SIM_RANDOM_START,SEED)" $(if $(IN_SIMULATOR),--simulator)

elab:
	$(ELAB_RUN) -f $(TOP_F)

coverage:
	$(PYTHON) scripts/coverage.py --sim-run "$(SIM_RUN)"

formal:
	bash scripts/formal.sh

SYNTH_UNITS := dfe cgen tbase rec sched corr csr
SYNTH_DIR   := build/synth
EVENT_UNITS := tbase

synth: $(addprefix synth-,$(SYNTH_UNITS)) synth-top

synth-top:
	SYNTH_RUN='$(SYNTH_RUN)' $(SYNTH_SCRIPT) lmk_top $(TOP_F) syn/lmk_top.sdc $(SYNTH_DIR)/lmk_top

synth-%:
	@mkdir -p $(SYNTH_DIR)
	{ echo '-f $(PKG_F)'; ls rtl/$*/*_pkg.sv 2>/dev/null; ls rtl/$*/*.sv | grep -v '_pkg\.sv$$'; } > $(SYNTH_DIR)/lmk_$*.f
	sed -e '$(if $(filter $*,$(EVENT_UNITS)),,/event_i/d)' syn/lmk_top.sdc > $(SYNTH_DIR)/lmk_$*.sdc
	SYNTH_RUN='$(SYNTH_RUN)' $(SYNTH_SCRIPT) lmk_$* $(SYNTH_DIR)/lmk_$*.f $(SYNTH_DIR)/lmk_$*.sdc $(SYNTH_DIR)/lmk_$*

mutants:
	$(PYTHON) scripts/mutants.py run $(if $(MUTANT_UNITS),--unit $(MUTANT_UNITS))

print-tools:
	@echo $(TOOL_NAMES)

clean:
	rm -rf build
