# Limerick-GNSS build and test targets.

include tools/tools.mk

PKG_F    := rtl/lmk_pkg.f
TOP_F    := rtl/lmk_top.f
WAIVERS  := rtl/lint/waivers.vlt
PYTHON   ?= python3
SEED     ?= 1
MUTANT_UNITS ?=

.PHONY: all lint test test-one elab mutants coverage formal synth pnr model clean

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
	$(PYTHON) scripts/coverage.py

formal:
	bash scripts/formal.sh

mutants:
	$(PYTHON) scripts/mutants.py run $(if $(MUTANT_UNITS),--unit $(MUTANT_UNITS))

clean:
	rm -rf build
