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

SYNTH_UNITS := dfe cgen tbase rec sched corr csr loop bsync snap acq
SYNTH_DIR   := build/synth
EVENT_UNITS := tbase

synth: $(addprefix synth-,$(SYNTH_UNITS)) synth-top

synth-top:
	SYNTH_RUN='$(SYNTH_RUN)' $(SYNTH_SCRIPT) lmk_top $(TOP_F) syn/lmk_top.sdc $(SYNTH_DIR)/lmk_top

synth-%:
	@mkdir -p $(SYNTH_DIR)
	{ echo '-f $(PKG_F)'; ls rtl/$*/*_pkg.sv 2>/dev/null; ls rtl/$*/*.sv | grep -v '_pkg\.sv$$'; } > $(SYNTH_DIR)/lmk_$*.f
	sed -e '$(if $(filter $*,$(EVENT_UNITS)),,/event_i/d)' syn/lmk_unit.sdc > $(SYNTH_DIR)/lmk_$*.sdc
	SYNTH_RUN='$(SYNTH_RUN)' $(SYNTH_SCRIPT) lmk_$* $(SYNTH_DIR)/lmk_$*.f $(SYNTH_DIR)/lmk_$*.sdc $(SYNTH_DIR)/lmk_$*

mutants:
	$(PYTHON) scripts/mutants.py run $(if $(MUTANT_UNITS),--unit $(MUTANT_UNITS))

print-tools:
	@echo $(TOOL_NAMES)

clean:
	rm -rf build

# ACQUISITION TARGETS
# Full-length runs of the search, clone and handover targets outside CI, the top-level ones in the
# simulator, which runs them several times faster than the Verilator build. Each run prints its
# figure on a line that starts with FIGURE.
ACQ_BUILD := $(or $(LMK_BUILD),build/test)
ACQ_UNIT_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 0

.PHONY: acq-targets

acq-targets:
	@mkdir -p $(ACQ_BUILD)/unit_acq_long
	verilator $(ACQ_UNIT_FLAGS) --top-module tb_acq --Mdir $(ACQ_BUILD)/unit_acq_long -o sim -f dv/unit/acq/acq.f > $(ACQ_BUILD)/unit_acq_long/build.log 2>&1
	$(ACQ_BUILD)/unit_acq_long/sim +LONG +SEED=1 > $(ACQ_BUILD)/unit_acq_long_1.log 2>&1; \
	unit=$$?; \
	$(PYTHON) scripts/run_tests.py --list dv/tests/acq_targets.txt --sim-run "$(SIM_RUN)" --simulator; \
	top=$$?; \
	grep -h '^FIGURE' $(ACQ_BUILD)/unit_acq_long_1.log $(ACQ_BUILD)/acq_*_full_1.log; \
	test $$unit -eq 0 -a $$top -eq 0

# LOOP TARGETS
# Full-length closed-loop campaigns of the tracking-loop targets around the lmk_loop RTL, and the
# fixed-point bounds. Each run prints its figure with its target on a line that starts with FIGURE.
LOOP_BUILD := $(or $(LMK_BUILD),build/test)
LOOP_UNIT_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 0
LOOP_CAMPAIGNS := noiseless sigma step slip queue

.PHONY: loop-targets

loop-targets:
	@mkdir -p $(LOOP_BUILD)/unit_loop_closed_long
	verilator $(LOOP_UNIT_FLAGS) --top-module tb_loop_closed --Mdir $(LOOP_BUILD)/unit_loop_closed_long -o sim -f dv/unit/loop_closed/loop_closed.f > $(LOOP_BUILD)/unit_loop_closed_long/build.log 2>&1
	status=0; \
	for campaign in $(LOOP_CAMPAIGNS); do \
	  $(LOOP_BUILD)/unit_loop_closed_long/sim +FULL +ONLY=$$campaign +SEED=$(SEED) > $(LOOP_BUILD)/loop_$${campaign}_full.log 2>&1 || status=1; \
	done; \
	$(PYTHON) dv/py/loop_bounds.py > $(LOOP_BUILD)/loop_bounds.log 2>&1 || status=1; \
	$(PYTHON) scripts/run_tests.py --list dv/tests/loop_targets.txt --sim-run "$(SIM_RUN)" || status=1; \
	grep -h '^FIGURE' $(foreach campaign,$(LOOP_CAMPAIGNS),$(LOOP_BUILD)/loop_$(campaign)_full.log) $(LOOP_BUILD)/loop_bounds.log \
	  $(LOOP_BUILD)/sim_target_ttime_1.log $(LOOP_BUILD)/sim_target_ttime_sigma_1.log; \
	test $$status -eq 0

# FULL-LENGTH TOP-LEVEL RUNS
# The long versions of the loop and bit synchronization tests, outside CI.
.PHONY: test-full

test-full:
	$(PYTHON) scripts/run_tests.py --list dv/tests/tests_full.txt --sim-run "$(SIM_RUN)" --sim-random-start "$(call SIM_RANDOM_START,SEED)"

# EQUIVALENCE
# Each unit's synthesized netlist against its RTL, unit by unit and outside CI. Only a proof passes,
# and a unit left undecided or out of time counts as unproved.
EQCHECK_DIR   := build/formal/eqcheck
EQCHECK_UNITS := $(SYNTH_UNITS)

.PHONY: eqcheck

eqcheck:
	@mkdir -p $(EQCHECK_DIR)
	@for unit in $(EQCHECK_UNITS); do \
	  { echo '-f $(PKG_F)'; ls rtl/$$unit/*_pkg.sv 2>/dev/null; ls rtl/$$unit/*.sv | grep -v '_pkg\.sv$$'; } \
	    > $(EQCHECK_DIR)/lmk_$$unit.f; \
	  case " $(EVENT_UNITS) " in \
	    *" $$unit "*) cp syn/lmk_unit.sdc $(EQCHECK_DIR)/lmk_$$unit.sdc ;; \
	    *) sed -e '/event_i/d' syn/lmk_unit.sdc > $(EQCHECK_DIR)/lmk_$$unit.sdc ;; \
	  esac; \
	done
	$(EQCHECK_SCRIPT) $(EQCHECK_DIR) $(addprefix lmk_,$(EQCHECK_UNITS)) > $(EQCHECK_DIR)/summary.txt; \
	  status=$$?; cat $(EQCHECK_DIR)/summary.txt; exit $$status
