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
	$(PYTHON) scripts/coverage.py --sim-run "$(SIM_RUN)" --sim-random-start "$(call SIM_RANDOM_START,SEED)"

formal:
	bash scripts/formal.sh

SYNTH_UNITS := dfe cgen tbase rec sched corr csr loop bsync snap acq att aid
SYNTH_DIR   := $(or $(LMK_BUILD),build)/synth
SYNTH_TOP   := $(SYNTH_DIR)/lmk_top
EVENT_UNITS := tbase

synth: synth-top

# The whole design from its units' netlists: every unit once against the unit constraints, then
# the top with each unit kept whole, timed as one netlist with the paths between units. The
# engine's netlist gets back the parameter that the top gives it, which only its assertions read.
synth-top:
	@failed=; for unit in $(SYNTH_UNITS); do \
	  $(MAKE) --no-print-directory synth-$$unit || failed="$$failed $$unit"; \
	done; \
	mkdir -p $(SYNTH_TOP)/units && \
	for unit in $(SYNTH_UNITS); do \
	  sed -E 's/^module lmk_corr\(/module lmk_corr #(parameter int unsigned ENGINE = 0) (/' \
	    $(SYNTH_DIR)/lmk_$$unit/lmk_$$unit.v > $(SYNTH_TOP)/units/lmk_$$unit.v || exit 1; \
	done; \
	syn/top_list.sh $(TOP_F) $(SYNTH_TOP)/units $(SYNTH_UNITS) > $(SYNTH_TOP)/lmk_top.f || exit 1; \
	rm -f $(SYNTH_TOP)/passed.txt; \
	git describe --always --dirty --abbrev=7 > $(SYNTH_TOP)/commit.txt; \
	tar -cf $(SYNTH_TOP)/rtl.tar rtl syn/lmk_top.sdc; \
	SYNTH_KEEP='$(addprefix lmk_,$(SYNTH_UNITS))' SYNTH_RUN='$(SYNTH_RUN)' \
	  $(SYNTH_SCRIPT) lmk_top $(SYNTH_TOP)/lmk_top.f syn/lmk_top.sdc $(SYNTH_TOP); status=$$?; \
	test -z "$$failed" || { echo "synth-top: units that missed alone:$$failed"; exit 1; }; \
	test $$status -eq 0 && cp $(SYNTH_TOP)/commit.txt $(SYNTH_TOP)/passed.txt; \
	exit $$status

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
# The campaigns run LMK_JOBS at a time, the shortest first.
LOOP_BUILD := $(or $(LMK_BUILD),build/test)
LOOP_UNIT_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 0
LOOP_CAMPAIGNS := queue sigma change pullin cn0 noise probe share loss slip step noiseless aided
LOOP_JOBS := $(or $(LMK_JOBS),1)

.PHONY: loop-targets

loop-targets:
	@mkdir -p $(LOOP_BUILD)/unit_loop_closed_long
	verilator $(LOOP_UNIT_FLAGS) --top-module tb_loop_closed --Mdir $(LOOP_BUILD)/unit_loop_closed_long -o sim -f dv/unit/loop_closed/loop_closed.f > $(LOOP_BUILD)/unit_loop_closed_long/build.log 2>&1
	status=0; \
	printf '%s\n' $(LOOP_CAMPAIGNS) | xargs -P $(LOOP_JOBS) -I{} sh -c \
	  '$(LOOP_BUILD)/unit_loop_closed_long/sim +FULL +ONLY={} +SEED=$(SEED) > $(LOOP_BUILD)/loop_{}_full.log 2>&1' || status=1; \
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
EQUIV_DIR   := build/formal/equiv
EQUIV_UNITS := $(SYNTH_UNITS)

.PHONY: equiv

equiv:
	@mkdir -p $(EQUIV_DIR)
	@for unit in $(EQUIV_UNITS); do \
	  { echo '-f $(PKG_F)'; ls rtl/$$unit/*_pkg.sv 2>/dev/null; ls rtl/$$unit/*.sv | grep -v '_pkg\.sv$$'; } \
	    > $(EQUIV_DIR)/lmk_$$unit.f; \
	  case " $(EVENT_UNITS) " in \
	    *" $$unit "*) cp syn/lmk_unit.sdc $(EQUIV_DIR)/lmk_$$unit.sdc ;; \
	    *) sed -e '/event_i/d' syn/lmk_unit.sdc > $(EQUIV_DIR)/lmk_$$unit.sdc ;; \
	  esac; \
	done
	$(EQUIV_SCRIPT) $(EQUIV_DIR) $(addprefix lmk_,$(EQUIV_UNITS)) > $(EQUIV_DIR)/summary.txt; \
	  status=$$?; cat $(EQUIV_DIR)/summary.txt; exit $$status

# LAYOUT
# The layout of lmk_top on IHP SG13G2 with the stock flow, outside CI: every unit laid out alone
# from one config, then the top from the routed units as blocks, with its gate-level run and the
# PDK's DRC. The settings are in syn/pnr. Every flow run stops past PNR_MEMORY_GIB of resident
# memory or PNR_MINUTES of wall clock.
include tools/pnr.mk

PNR_BUILD          := $(abspath $(or $(LMK_BUILD),build)/pnr)
PNR_MEMORY_GIB     ?= 12
PNR_MINUTES        ?= 60
PNR_CORES          ?= 3
PNR_LIMITS         := bash syn/pnr/run_flow.sh

# UNIT LAYOUT
# Each unit of lmk_top laid out alone, from one config (syn/pnr/unit) and one SDC, in the order of
# PNR_UNITS and one flow at a time. The RTL of PNR_COMMIT is exported first, so that uncommitted
# edits never reach a layout. The layout starts from the netlist of the unit's equivalence check,
# and its routed netlist is then proved against the same reference.
PNR_UNITS     ?= cgen tbase snap rec csr dfe corr loop bsync acq sched att aid
PNR_COMMIT    ?= HEAD
PNR_UNIT_WORK  = $(PNR_BUILD)/unit
PNR_UNIT_EQ    = $(PNR_UNIT_WORK)/equiv
PNR_UNIT_OUT   = $(PNR_UNIT_WORK)/$(1)/ihp-sg13g2/lmk_$(2)/base

.PHONY: pnr-unit pnr-units pnr-unit-report

pnr-unit:
	@test -n "$(UNIT)" || { echo "pnr-unit: give UNIT, one of $(PNR_UNITS)"; exit 1; }
	@mkdir -p $(PNR_UNIT_EQ)
	# Nothing of an earlier run of the unit may stand in for this one.
	rm -rf $(foreach d,results reports logs objects,$(call PNR_UNIT_OUT,$(d),$(UNIT))) $(PNR_UNIT_EQ)/lmk_$(UNIT) \
	  $(addprefix $(PNR_UNIT_WORK)/lmk_$(UNIT),.log .usage .eq .rtl _typ.log)
	rm -rf $(PNR_UNIT_WORK)/rtl_$(UNIT) && mkdir -p $(PNR_UNIT_WORK)/rtl_$(UNIT)
	git archive $(PNR_COMMIT) rtl syn/lmk_unit.sdc | tar -x -C $(PNR_UNIT_WORK)/rtl_$(UNIT)
	cd $(PNR_UNIT_WORK)/rtl_$(UNIT) && \
	  { echo '-f $(PKG_F)'; ls rtl/$(UNIT)/*_pkg.sv 2>/dev/null; ls rtl/$(UNIT)/*.sv | grep -v '_pkg\.sv$$'; } \
	    > $(PNR_UNIT_EQ)/lmk_$(UNIT).f && \
	  sed -e '$(if $(filter $(UNIT),$(EVENT_UNITS)),,/event_i/d)' syn/lmk_unit.sdc > $(PNR_UNIT_EQ)/lmk_$(UNIT).sdc && \
	  $(abspath $(EQUIV_SCRIPT)) --prepare $(PNR_UNIT_EQ) lmk_$(UNIT)
	git log -1 --format='%h %cI' $(PNR_COMMIT) -- rtl/$(UNIT) rtl/pkg rtl/common rtl/include rtl/lmk_pkg.f > $(PNR_UNIT_WORK)/lmk_$(UNIT).rtl
	# The flow's own make runs one step at a time, so it must not join the job slots of make pnr.
	MAKEFLAGS= $(PNR_LIMITS) $(PNR_UNIT_WORK)/lmk_$(UNIT).log $(PNR_MEMORY_GIB) $(PNR_MINUTES) $(PNR_RUN) \
	  WORK_HOME=$(PNR_UNIT_WORK) NUM_CORES=$(PNR_CORES) DESIGN_CONFIG=$(abspath syn/pnr/unit/config.mk) \
	  LMK_UNIT=$(UNIT) LMK_UNIT_NETLIST=$(PNR_UNIT_EQ)/lmk_$(UNIT)/in/lmk_$(UNIT).v finish generate_abstract
	# The top's block support also needs a typical model, written with the slow corner beside it
	# because the unit's constraints name the slow library.
	MAKEFLAGS= $(PNR_RUN) WORK_HOME=$(PNR_UNIT_WORK) NUM_CORES=$(PNR_CORES) DESIGN_CONFIG=$(abspath syn/pnr/unit/config.mk) \
	  LMK_UNIT=$(UNIT) LMK_UNIT_NETLIST=$(PNR_UNIT_EQ)/lmk_$(UNIT)/in/lmk_$(UNIT).v CORNERS='slow typ' do-generate_abstract \
	  > $(PNR_UNIT_WORK)/lmk_$(UNIT)_typ.log 2>&1
	cd $(PNR_UNIT_WORK)/rtl_$(UNIT) && \
	  $(abspath $(EQUIV_SCRIPT)) --routed $(PNR_UNIT_WORK)/results/ihp-sg13g2/{unit}/base/6_final.v $(PNR_UNIT_EQ) lmk_$(UNIT) \
	  > $(PNR_UNIT_WORK)/lmk_$(UNIT).eq; status=$$?; cat $(PNR_UNIT_WORK)/lmk_$(UNIT).eq; exit $$status
	$(MAKE) --no-print-directory pnr-unit-report PNR_UNITS=$(UNIT)

# Every unit is tried, and the target fails if any of them did.
pnr-unit-%:
	$(MAKE) --no-print-directory pnr-unit UNIT=$*

pnr-units:
	@failed=; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit UNIT=$$unit || failed="$$failed $$unit"; \
	done; \
	$(MAKE) --no-print-directory pnr-unit-report; \
	test -z "$$failed" || { echo "pnr-units: failed:$$failed"; exit 1; }

pnr-unit-report:
	$(PYTHON) syn/pnr/report.py --units $(PNR_UNIT_WORK) $(PNR_UNITS)

# RELEASE LAYOUT
# make pnr is the layout of a release, after make synth. The top is far past 40,000 cells, so it is
# laid out unit by unit: every unit of PNR_UNITS, PNR_JOBS flows at a time, each tried whatever the
# others did. The netlist of make synth then runs a top-level test at gate level. The target fails
# if a unit misses any figure of the report, if a layout or proof did not finish, or if the
# gate-level run fails.
PNR_JOBS ?= 2

.PHONY: pnr

pnr:
	@missing='$(filter-out $(PNR_UNITS),$(SYNTH_UNITS))'; \
	test -z "$$missing" || { echo "pnr: PNR_UNITS leaves out $$missing"; exit 1; }
	@test "$(PNR_COMMIT)" != HEAD || git diff --quiet HEAD -- rtl syn tools dv/gate Makefile \
	  || { echo "pnr: the RTL, the layout settings or the scripts differ from HEAD; commit them first"; exit 1; }
	@test -r $(SYNTH_TOP)/passed.txt || { echo "pnr: no passing make synth in $(SYNTH_TOP), run make synth first"; exit 1; }
	@test "$$(cat $(SYNTH_TOP)/passed.txt)" = "$$(git describe --always --abbrev=7 $(PNR_COMMIT))" \
	  || { echo "pnr: make synth ran on $$(cat $(SYNTH_TOP)/passed.txt), not on $(PNR_COMMIT)"; exit 1; }
	@failed=; \
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-unit-,$(PNR_UNITS)) || failed="$$failed layout"; \
	$(MAKE) --no-print-directory gatelevel-synth || failed="$$failed gatelevel-synth"; \
	echo "pnr: figures of every unit"; \
	$(MAKE) --no-print-directory pnr-unit-report || failed="$$failed report"; \
	test -z "$$failed" || { echo "pnr: failed:$$failed"; exit 1; }; \
	echo "pnr: every unit met, and the netlist of make synth passed $(GATE_SYNTH_TEST) at gate level"

# TOP LAYOUT
# lmk_top from the routed units of PNR_UNITS as blocks (syn/pnr/top), with the top module of the
# netlist of make synth-top. Each unit's abstract, timing models and GDS are copied to where the
# flow's block support looks for them. The repeated units keep one name, as the flow takes no
# variants of a block.
PNR_TOP_WORK    = $(PNR_BUILD)/top
PNR_TOP_OUT     = $(PNR_TOP_WORK)/$(1)/ihp-sg13g2/lmk_top/base
PNR_TOP_NETLIST = $(PNR_TOP_WORK)/lmk_top.v

.PHONY: pnr-top pnr-top-report

pnr-top:
	@mkdir -p $(PNR_TOP_WORK)
	awk '/^module lmk_top\(/,/^endmodule/' $(SYNTH_TOP)/lmk_top.v \
	  | sed -E 's/^( +lmk_[a-z]+)__[0-9a-f]+ /\1 /' > $(PNR_TOP_NETLIST)
	cp $(SYNTH_TOP)/commit.txt $(PNR_TOP_WORK)/lmk_top.rtl
	@for unit in $(PNR_UNITS); do \
	  from=$(call PNR_UNIT_OUT,results,$$unit); \
	  to=$(PNR_TOP_WORK)/results/ihp-sg13g2/lmk_top_lmk_$$unit/base; \
	  mkdir -p $$to && \
	  for f in lmk_$$unit.lef lmk_$$unit\_slow.lib lmk_$$unit\_fast.lib lmk_$$unit\_typ.lib 6_final.gds; do \
	    cp $$from/$$f $$to/$$f || exit 1; \
	  done; \
	done
	$(PNR_LIMITS) $(PNR_TOP_WORK)/lmk_top.log $(PNR_MEMORY_GIB) $(PNR_MINUTES) $(PNR_RUN) \
	  WORK_HOME=$(PNR_TOP_WORK) NUM_CORES=$(PNR_CORES) DESIGN_CONFIG=$(abspath syn/pnr/top/config.mk) \
	  LMK_TOP_NETLIST=$(PNR_TOP_NETLIST) LMK_BLOCKS='$(addprefix lmk_,$(PNR_UNITS))'
	-$(MAKE) --no-print-directory pnr-top-eq
	$(MAKE) --no-print-directory pnr-top-report

pnr-top-report:
	$(PYTHON) syn/pnr/report.py $(PNR_TOP_WORK)

# The top's routed netlist against the RTL that make synth-top read, with every unit a black box on
# both sides. The engine's parameter is taken out of a copy of the top, because only the engine's
# assertions read it and a block takes none.
PNR_TOP_EQ    = $(PNR_TOP_WORK)/equiv
PNR_TOP_BOXES = $(addprefix lmk_,$(PNR_UNITS))

.PHONY: pnr-top-eq

pnr-top-eq:
	rm -rf $(PNR_TOP_WORK)/rtl && mkdir -p $(PNR_TOP_WORK)/rtl $(PNR_TOP_EQ)
	tar -xf $(SYNTH_TOP)/rtl.tar -C $(PNR_TOP_WORK)/rtl
	cd $(PNR_TOP_WORK)/rtl && \
	  perl -0pi -e 's/lmk_corr\s*#\(\s*\.ENGINE\(e\)\s*\)/lmk_corr/' rtl/top/lmk_top.sv && \
	  cp $(TOP_F) $(PNR_TOP_EQ)/lmk_top.f && \
	  cp syn/lmk_top.sdc $(PNR_TOP_EQ)/lmk_top.sdc && \
	  EQUIV_BOXES='$(PNR_TOP_BOXES)' $(abspath $(EQUIV_SCRIPT)) --prepare $(PNR_TOP_EQ) lmk_top && \
	  EQUIV_BOXES='$(PNR_TOP_BOXES)' $(abspath $(EQUIV_SCRIPT)) \
	    --routed $(call PNR_TOP_OUT,results)/6_final.v $(PNR_TOP_EQ) lmk_top > $(PNR_TOP_WORK)/lmk_top.eq; \
	  status=$$?; cat $(PNR_TOP_WORK)/lmk_top.eq; exit $$status

# GATE LEVEL
# The routed top with the routed units, and the netlist of make synth-top, from unknown values with
# the PDK's cell and SRAM models. A run passes on the test's own verdict and on the bench's check
# that every control output was known on each cycle after reset, for one cycle at least.
GATE_BUILD    = $(PNR_BUILD)/gate
GATE_SEED    ?= 1
GATE_TESTS   ?= sys_reg_reset sys_reg_rw_random track_tic_dump
GATE_MINUTES ?= 90
GATE_PDK     := $(or $(PDK_ROOT),/opt/pdk)/ihp-sg13g2/libs.ref
GATE_CELLS    = $(GATE_PDK)/sg13g2_stdcell/verilog/sg13g2_stdcell.v \
                $(GATE_PDK)/sg13g2_stdcell/verilog/sg13g2_udp.v
GATE_MODELS   = $(GATE_CELLS) $(wildcard $(GATE_PDK)/sg13g2_sram/verilog/RM_IHPSG13_*.v)
GATE_NETLISTS = $(call PNR_TOP_OUT,results)/6_final.v \
                $(foreach unit,$(PNR_UNITS),$(call PNR_UNIT_OUT,results,$(unit))/6_final.v)
GATE_SYNTH_TEST ?= sys_reg_reset

# The front-end probe is bound into the RTL of lmk_dfe and reads its struct ports, which a netlist
# does not keep, but the tests read the probe's log class. Its package alone is taken from its file.
GATE_PROBE_PKG = $(GATE_BUILD)/lmk_dfe_probe_pkg.sv

$(GATE_PROBE_PKG): dv/tb/lmk_dfe_probe.sv
	@mkdir -p $(GATE_BUILD)
	awk '/^package lmk_dfe_probe_pkg;/,/^endpackage/' $< > $@
	grep -q '^endpackage' $@ || { rm -f $@; echo "gatelevel: no probe package in $<"; exit 1; }

GATE_TOP_RUN = \
	$(PNR_LIMITS) $(1).log $(PNR_MEMORY_GIB) $(GATE_MINUTES) \
	  $(SIM_RUN) $(GATE_SIM_OPTS) -f dv/gate/top.f $(GATE_PROBE_PKG) $(GATE_MODELS) $(2) \
	  --top tb_gate_top --seed $(GATE_SEED) +SEED=$(GATE_SEED) +TEST=$(3) || exit 1; \
	grep -q "TEST PASSED: $(3)" $(1).log || { echo "gatelevel: $(3) failed"; exit 1; }; \
	grep -Eq '^control outputs: [1-9][0-9]* cycles after reset, 0 with an unknown bit' $(1).log \
	  || { echo "gatelevel: $(3) left a control output unknown"; exit 1; }

.PHONY: gatelevel gatelevel-engine gatelevel-cgen gatelevel-top gatelevel-synth gatelevel-units

gatelevel: gatelevel-engine gatelevel-cgen gatelevel-top

# The routed engine and code generator alone, in their own unit testbenches.
gatelevel-engine:
	@mkdir -p $(GATE_BUILD)
	sed -E 's/^module lmk_corr ?\(/module lmk_corr_routed (/' $(call PNR_UNIT_OUT,results,corr)/6_final.v \
	  > $(GATE_BUILD)/lmk_corr_routed.v
	$(SIM_RUN) $(GATE_SIM_OPTS) -f dv/gate/corr.f $(GATE_BUILD)/lmk_corr_routed.v $(GATE_CELLS) \
	  --top tb --seed $(GATE_SEED) +seed=$(GATE_SEED) > $(GATE_BUILD)/unit_corr.log 2>&1
	grep -q 'TEST PASSED' $(GATE_BUILD)/unit_corr.log

gatelevel-cgen:
	@mkdir -p $(GATE_BUILD)
	$(SIM_RUN) $(GATE_SIM_OPTS) -f dv/gate/cgen.f $(call PNR_UNIT_OUT,results,cgen)/6_final.v $(GATE_CELLS) \
	  --top tb_cgen --seed $(GATE_SEED) > $(GATE_BUILD)/unit_cgen.log 2>&1
	grep -Eq 'tb_cgen: [1-9][0-9]* windows, 0 errors' $(GATE_BUILD)/unit_cgen.log

gatelevel-top: $(GATE_PROBE_PKG)
	@for test in $(GATE_TESTS); do \
	  $(call GATE_TOP_RUN,$(GATE_BUILD)/top_$$test,$(GATE_NETLISTS),$$test); \
	done

gatelevel-synth: $(GATE_PROBE_PKG)
	@$(call GATE_TOP_RUN,$(GATE_BUILD)/synth_$(GATE_SYNTH_TEST),$(SYNTH_TOP)/lmk_top.v,$(GATE_SYNTH_TEST))
	@tail -n 4 $(GATE_BUILD)/synth_$(GATE_SYNTH_TEST).log

# The top module of the netlist of make synth-top with every routed unit of PNR_UNITS, through the
# tests of GATE_TESTS, for as long as the top has no layout of its own. The top module is taken out
# as pnr-top takes it.
GATE_UNITS_TOP      = $(GATE_BUILD)/lmk_top_synth.v
GATE_UNITS_NETLISTS = $(GATE_UNITS_TOP) \
                      $(foreach unit,$(PNR_UNITS),$(call PNR_UNIT_OUT,results,$(unit))/6_final.v)

gatelevel-units: $(GATE_PROBE_PKG)
	awk '/^module lmk_top\(/,/^endmodule/' $(SYNTH_TOP)/lmk_top.v \
	  | sed -E 's/^( +lmk_[a-z]+)__[0-9a-f]+ /\1 /' > $(GATE_UNITS_TOP)
	@grep -q '^endmodule' $(GATE_UNITS_TOP) || { echo "gatelevel: no lmk_top in $(SYNTH_TOP)/lmk_top.v"; exit 1; }
	@for test in $(GATE_TESTS); do \
	  $(call GATE_TOP_RUN,$(GATE_BUILD)/units_$$test,$(GATE_UNITS_NETLISTS),$$test); \
	done

# PDK DRC
# DRC_DESIGN names a unit (cgen, .. sched) or top.
DRC_DESIGN ?= top
DRC_CORES  ?= 3
DRC_GDS     = $(if $(filter top,$(DRC_DESIGN)),$(call PNR_TOP_OUT,results),$(call PNR_UNIT_OUT,results,$(DRC_DESIGN)))/6_final.gds

.PHONY: drc

drc:
	$(PYTHON) syn/pnr/drc.py $(DRC_GDS) $(PNR_BUILD)/drc_$(DRC_DESIGN) --cores $(DRC_CORES)
