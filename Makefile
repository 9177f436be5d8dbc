# =============================================================================
# Makefile: lint, test, elaboration, models, mutants and synthesis
# =============================================================================

SHELL := /bin/bash
export TMPDIR := /tmp

NPROC          := $(shell nproc)
VERILATOR      ?= verilator
VERILATOR_JOBS ?= 2
TEST_JOBS      ?= $(shell echo $$(( $(NPROC) > 2 ? $(NPROC) / 2 : 1 )))
TESTS          ?=

WAIVERS := rtl/bat_lint_waivers.vlt

# =============================================================================
# Common Verilator flags
# =============================================================================
VERILATOR_FLAGS := --cc --exe --build -j $(VERILATOR_JOBS) --assert \
                   --x-assign unique --x-initial unique \
                   -CFLAGS -O2 --prefix Vtb -o Vtb $(WAIVERS)

.PHONY: all lint test coverage elab model mutants synth synth-unit pnr clean FORCE

all: lint test elab

# =============================================================================
# Static checks
# =============================================================================
lint:
	scripts/lint.sh

elab:
	scripts/elab.sh

# =============================================================================
# Simulation
# =============================================================================
# A test binary is rebuilt on every call, Verilator skips unchanged sources.
build/%/Vtb: FORCE
	@testf=""; \
	for candidate in dv/unit/$*/test.f dv/top/$*/test.f; do \
	  if [ -f "$$candidate" ]; then testf=$$candidate; break; fi; \
	done; \
	if [ -z "$$testf" ]; then echo "no test.f for test $*" >&2; exit 1; fi; \
	mkdir -p build/$*; \
	$(VERILATOR) $(VERILATOR_FLAGS) -Mdir build/$* -f $$testf > build/$*/build.log 2>&1 \
	  || { tail -n 40 build/$*/build.log >&2; echo "build of $* failed" >&2; exit 1; }

test:
	python3 scripts/run_tests.py --jobs $(TEST_JOBS) $(if $(TESTS),--runs "$(TESTS)")

# =============================================================================
# Code coverage
# =============================================================================
coverage:
	python3 scripts/coverage.py --jobs $(TEST_JOBS) $(if $(TESTS),--runs "$(TESTS)")

# =============================================================================
# Formal proofs, SymbiYosys at reduced sizes
# =============================================================================
# make formal: run every proof in formal/proofs.list into build/formal
.PHONY: formal
formal:
	formal/run.sh

# =============================================================================
# Protocol models, outside CI
# =============================================================================
model:
	scripts/model.sh

# =============================================================================
# Mutation runs
# =============================================================================
MUTANT_TABLE ?= doc/mutants.rst

mutants:
	python3 scripts/mutants.py run --table $(MUTANT_TABLE) --units dv/mutant_units.list \
	  --jobs $(TEST_JOBS)

# make equiv: only the miter proofs of the rows listed as equivalent
# make mutants-check: each row found, moved, ambiguous or gone in the source
.PHONY: equiv mutants-check
equiv:
	python3 scripts/mutants.py run --table $(MUTANT_TABLE) --units dv/mutant_units.list \
	  --jobs $(TEST_JOBS) --equivalent-only

mutants-check:
	python3 scripts/mutants.py check --table $(MUTANT_TABLE)

# =============================================================================
# Synthesis and layout, outside CI
# =============================================================================
FLOW_HOME ?= /opt/orfs/flow
PNR_WORK  ?= /tmp/bat_pnr
UNIT      ?= bat_filter
NUM_CORES ?= 4
ORFS      = $(MAKE) -C $(PNR_WORK)/$(1) -f $(FLOW_HOME)/Makefile \
            DESIGN_CONFIG=$(CURDIR)/syn/config.mk FLOW_HOME=$(FLOW_HOME) \
            BAT_ROOT=$(CURDIR) BAT_DESIGN=$(2) NUM_CORES=$(NUM_CORES) WORK_HOME=$(PNR_WORK)/$(1)

# Synthesis stops at the netlist, which is what syn/sta_unit.tcl times. The
# database step of the flow takes longer than synthesis on the large units.
SYNTH_NETLIST = $(PNR_WORK)/$(1)/results/asap7/$(1)/base/1_2_yosys.v

synth:
	mkdir -p $(PNR_WORK)/bat_top
	$(call ORFS,bat_top,bat_top) $(call SYNTH_NETLIST,bat_top)
	set -o pipefail; BAT_UNIT=bat_top PNR_WORK=$(PNR_WORK) sta -no_init -exit syn/sta_unit.tcl \
	  | tee $(PNR_WORK)/bat_top/sta_setup.log

synth-unit:
	mkdir -p $(PNR_WORK)/$(UNIT)
	$(call ORFS,$(UNIT),$(UNIT)) $(call SYNTH_NETLIST,$(UNIT))
	set -o pipefail; BAT_UNIT=$(UNIT) PNR_WORK=$(PNR_WORK) sta -no_init -exit syn/sta_unit.tcl \
	  | tee $(PNR_WORK)/$(UNIT)/sta_setup.log

pnr:
	mkdir -p $(PNR_WORK)/$(UNIT)
	$(call ORFS,$(UNIT),$(UNIT)) BAT_REDUCED=1

clean:
	rm -rf build

FORCE:
