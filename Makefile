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

# Every CI step prints its start and end on one time line
ELAPSED := scripts/elapsed.sh

# =============================================================================
# Common Verilator flags
# =============================================================================
# Code run once at start-up is compiled without optimisation, because GCC at
# -O2 took over half an hour on the coverage set-up function of one build.
# Under make -j the C++ compile takes its jobs from make's job server, else
# it runs VERILATOR_JOBS at a time. Every generated file is compiled on its
# own (no output groups), which spreads a build over more jobs and took 10%
# less CPU time on test top than two groups.
#
# The Verilator runtime is compiled at -O3, because every concurrent
# assertion and cover calls its assertion-control query twice per clock, and
# at -O2 that one function took 12% of the time of a top-level run with
# coverage.
BUILD_JOBS      = $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j $(VERILATOR_JOBS))
VERILATOR_FLAGS = --cc --exe --build $(BUILD_JOBS) \
                  --output-groups 0 --assert --x-assign unique --x-initial unique \
                  -MAKEFLAGS OPT_FAST=-O2 -MAKEFLAGS OPT_GLOBAL=-O3 -MAKEFLAGS OPT_SLOW=-O0 \
                  --prefix Vtb -o Vtb $(WAIVERS)

# Verilator leaves OBJCACHE empty unless told, so without this no build uses
# ccache. One cache in build/ccache serves every build of a clone. Testbench
# files that include Vtb.h differ between parameter sets, so the top-level
# builds share only the Verilator runtime and the files that do not include it.
ifneq ($(shell command -v ccache),)
export OBJCACHE        ?= ccache
export CCACHE_DIR      ?= $(CURDIR)/build/ccache
export CCACHE_BASEDIR  ?= $(CURDIR)
export CCACHE_NOHASHDIR = 1
endif

.PHONY: all lint test coverage elab model mutants budget synth synth-unit pnr pnr-check gate-sim \
        gate-reset clean FORCE

all: lint test elab

# =============================================================================
# Static checks
# =============================================================================
lint:
	$(ELAPSED) lint scripts/lint.sh

elab:
	$(ELAPSED) elab scripts/elab.sh

# =============================================================================
# Simulation
# =============================================================================
# A test binary is rebuilt on every call, Verilator skips unchanged sources.
# With COVERAGE=1 the build carries line and user coverage points, and a
# writer bound into the test top saves them to BAT_COV_FILE at the end.
COVERAGE       ?= 1
COVERAGE_FLAGS := --coverage-line --coverage-user dv/coverage_waivers.vlt \
                  dv/coverage/bat_cov_dump.sv dv/coverage/bat_cov_dump.cpp

# Generated functions are split into smaller ones, because GCC takes far
# longer on very large functions. At 1,000 statements test top built in 40%
# less CPU time and ran no slower, while top_c256 without coverage ran up to
# 10% slower, so builds without coverage split at 5,000 (27% less CPU time,
# no slower).
covered = $(and $(filter 1,$(COVERAGE)),$(if $(filter $(1),$(COVERAGE_LEFT_OUT)),,yes))
split_cfuncs = --output-split-cfuncs $(if $(call covered,$(1)),1000,5000)

# Builds made without coverage, the top-level ones to keep compile time down
#   perf, perf4096,       same RTL as test top, they measure rates and bytes
#   perf_w4096, perf_p4   (perf_w4096 at MAX_WIDTH 4,096, perf_p4 also at
#                         PIX_PER_CLK 4)
#   top_c256 to top_w4096 one parameter changed each, five of the values
#                         are built with coverage by unit tests
#   model_check           plain C++ without RTL, built by its own rule below
COVERAGE_LEFT_OUT := perf perf4096 perf_w4096 perf_p4 top_c256 top_c1024 top_os64 top_os256 \
                     top_p1 top_p4 top_w1280 top_w4096 model_check

build/%/Vtb: FORCE
	+@testf=""; \
	for candidate in dv/unit/$*/test.f dv/top/$*/test.f; do \
	  if [ -f "$$candidate" ]; then testf=$$candidate; break; fi; \
	done; \
	if [ -z "$$testf" ]; then echo "no test.f for test $*" >&2; exit 1; fi; \
	top=$$(awk '$$1 == "--top-module" { print $$2 }' $$testf); \
	if [ -z "$$top" ]; then echo "no --top-module in $$testf" >&2; exit 1; fi; \
	mkdir -p build/$*; \
	$(VERILATOR) $(VERILATOR_FLAGS) $(call split_cfuncs,$*) \
	  $(if $(call covered,$*),$(COVERAGE_FLAGS) +define+BAT_COV_TOP=$$top) \
	  -Mdir build/$* -f $$testf > build/$*/build.log 2>&1 \
	  || { tail -n 40 build/$*/build.log >&2; echo "build of $* failed" >&2; exit 1; }

# The model check holds no RTL. It is built with g++ under the binary name
# that the test runner starts, and this rule takes precedence over the
# Verilator pattern rule above.
MODEL_CHECK_SOURCES := $(wildcard dv/model/check/*.cpp) dv/model/bat_model.cpp \
                       dv/model/bat_frame_model.cpp dv/model/bat_band_model.cpp \
                       dv/model/bat_geom_ref.cpp

build/model_check/Vtb: $(MODEL_CHECK_SOURCES) $(wildcard dv/model/check/*.h) \
                       $(wildcard dv/model/*.h) sw/bat_regs.h
	@mkdir -p build/model_check
	g++ -O2 -std=c++17 -Wall -Wextra -Werror -Idv/model -Idv/model/check -Isw \
	  $(MODEL_CHECK_SOURCES) -o $@

# Mutants are judged by pass or fail only, so their builds leave coverage out
mutants: export COVERAGE = 0

# make test writes build/cov/data/<run>.dat for every run when COVERAGE=1.
# Its exit status goes to build/test.status, so that make coverage in the
# same call waits for the runs whether or not they passed. The runners find
# make's job server in MAKEFLAGS, and their recipes are not marked with +,
# so that make -n does not start them and --output-sync holds their output.
test: build/test.status
	@exit "$$(cat $<)"

build/test.status: FORCE
	@mkdir -p build
	COVERAGE=$(COVERAGE) $(ELAPSED) test python3 scripts/run_tests.py --jobs $(TEST_JOBS) \
	  $(if $(TESTS),--runs "$(TESTS)"); echo $$? > $@

# =============================================================================
# Code coverage
# =============================================================================
# make coverage merges and reports the data of the last make test, it does
# not run the tests itself
coverage: $(if $(filter test,$(MAKECMDGOALS)),build/test.status)
	$(ELAPSED) coverage python3 scripts/coverage.py --left-out "$(COVERAGE_LEFT_OUT)" \
	  $(if $(TESTS),--runs "$(TESTS)")

# =============================================================================
# Formal proofs, SymbiYosys at reduced sizes
# =============================================================================
# make formal: run every proof in formal/proofs.list into build/formal
.PHONY: formal
formal:
	$(ELAPSED) formal formal/run.sh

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
	$(ELAPSED) mutants python3 scripts/mutants.py run --table $(MUTANT_TABLE) \
	  --units dv/mutant_units.list --jobs $(TEST_JOBS)

# make equiv: only the miter proofs of the rows listed as equivalent
# make mutants-check: each row found, moved, ambiguous or gone in the source
.PHONY: equiv mutants-check
equiv:
	python3 scripts/mutants.py run --table $(MUTANT_TABLE) --units dv/mutant_units.list \
	  --jobs $(TEST_JOBS) --equivalent-only

mutants-check:
	python3 scripts/mutants.py check --table $(MUTANT_TABLE)

# =============================================================================
# Port budgets, fast corner
# =============================================================================
# make budget: hold slack of a driving and a receiving fixture unit, each
# alone with syn/constraint.sdc and joined, at BC with an ideal clock
budget:
	FLOW_HOME=$(FLOW_HOME) $(ELAPSED) budget syn/budget_check.sh

# =============================================================================
# Synthesis and layout, outside CI
# =============================================================================
FLOW_HOME ?= /opt/orfs/flow
PNR_WORK  ?= /tmp/bat_pnr
UNIT      ?= bat_filter
NUM_CORES ?= 4
# BLOCKS is cleared for the flow, because the flow would otherwise inherit it
# from this command line and build the blocks by its own rules.
ORFS      = $(MAKE) -C $(PNR_WORK)/$(1) -f $(FLOW_HOME)/Makefile \
            DESIGN_CONFIG=$(CURDIR)/syn/config.mk FLOW_HOME=$(FLOW_HOME) \
            BAT_ROOT=$(CURDIR) BAT_DESIGN=$(2) NUM_CORES=$(NUM_CORES) WORK_HOME=$(PNR_WORK)/$(1) \
            BLOCKS=

# Synthesis stops at the netlist, which is what syn/sta_unit.tcl times. The
# database step of the flow takes longer than synthesis on the large units.
SYNTH_NETLIST = $(PNR_WORK)/$(1)/results/asap7/$(1)/base/1_2_yosys.v

# SYNTH_KEEP=<NAND2 equivalents> keeps the modules above that size in make
# synth and make synth-unit (empty for a flat netlist)
SYNTH_KEEP ?=

synth:
	mkdir -p $(PNR_WORK)/bat_top
	$(call ORFS,bat_top,bat_top) BAT_SYNTH_KEEP=$(SYNTH_KEEP) $(call SYNTH_NETLIST,bat_top)
	set -o pipefail; BAT_UNIT=bat_top PNR_WORK=$(PNR_WORK) sta -no_init -exit syn/sta_unit.tcl \
	  | tee $(PNR_WORK)/bat_top/sta_setup.log

synth-unit:
	mkdir -p $(PNR_WORK)/$(UNIT)
	$(call ORFS,$(UNIT),$(UNIT)) BAT_SYNTH_KEEP=$(SYNTH_KEEP) $(call SYNTH_NETLIST,$(UNIT))
	set -o pipefail; BAT_UNIT=$(UNIT) PNR_WORK=$(PNR_WORK) sta -no_init -exit syn/sta_unit.tcl \
	  | tee $(PNR_WORK)/$(UNIT)/sta_setup.log

# make pnr lays out one unit at its default size, then reads its routed
# timing per corner and checks the flow's reports with syn/check_pnr.py.
# BLOCKS="<module> ..." first lays out each of those submodules of the unit
# as a macro from the same config and SDC, at the parameters given in
# <module>_PARAMS, and the unit is then laid out around them. Every instance
# of a block must have the block's parameters, which syn/block_params.py
# checks first.
BLOCKS ?=

# PNR_STAGE=<flow target> stops the unit after that target of the flow, for
# example floorplan, which ends with the power grid, and leaves out the check.
# BLOCK_ABSTRACT=<stage> writes each block's abstract from that stage of the
# block, for example 3_2_place_iop, the first with its pins placed. Such an
# abstract is only good for floorplan trials of the unit, because its timing
# model has no clock tree and no routed parasitics.
PNR_STAGE      ?=
BLOCK_ABSTRACT ?=

BLOCK_FLOW   = $(call ORFS,$(UNIT),$(1)) BAT_NICKNAME=$(UNIT)_$(1) BAT_PARAMS="$($(1)_PARAMS)"
BLOCK_STAGE  = $(PNR_WORK)/$(UNIT)/results/asap7/$(UNIT)_$(1)/base/$(BLOCK_ABSTRACT).odb
BLOCK_BUILD  = $(if $(BLOCK_ABSTRACT), \
                 $(call BLOCK_FLOW,$(1)) $(call BLOCK_STAGE,$(1)) && \
                 $(call BLOCK_FLOW,$(1)) do-generate_abstract ABSTRACT_SOURCE=$(BLOCK_ABSTRACT), \
                 $(call BLOCK_FLOW,$(1)) generate_abstract)
UNIT_FLOW    = $(call ORFS,$(UNIT),$(UNIT)) BAT_BLOCKS="$(BLOCKS)"
CORNER_CHECK = $(2) run RUN_SCRIPT=$(CURDIR)/syn/sta_corners.tcl RUN_LOG_NAME_STEM=sta_corners || status=1; \
               python3 syn/check_pnr.py --work $(PNR_WORK)/$(UNIT) --design $(1) || status=1;

pnr:
	mkdir -p $(PNR_WORK)/$(UNIT)
	$(if $(strip $(BLOCKS)),python3 syn/block_params.py --unit $(UNIT) --params "$(BAT_PARAMS)" \
	  $(foreach block,$(BLOCKS),--block $(block) "$($(block)_PARAMS)"))
	$(foreach block,$(BLOCKS),$(call BLOCK_BUILD,$(block)) && ) true
	$(UNIT_FLOW) $(PNR_STAGE)
	$(if $(PNR_STAGE),,$(MAKE) pnr-check)

# Every block is checked as well, and the check fails if any of them fails.
# The timer's log is read even when its run fails, to show what is missing.
pnr-check:
	status=0; \
	$(foreach block,$(BLOCKS),$(call CORNER_CHECK,$(UNIT)_$(block),$(call BLOCK_FLOW,$(block)))) \
	$(call CORNER_CHECK,$(UNIT),$(UNIT_FLOW)) \
	exit $$status

# =============================================================================
# Netlist checks, outside CI
# =============================================================================
# Both use the synthesized netlist of the unit's make pnr or make synth-unit
# build. gate-sim runs one top-level test with that unit as its netlist, and
# gate-reset starts the netlist from X in Icarus and checks that its control
# outputs are known after reset. BAT_PARAMS must repeat the top parameters of
# the netlist's synthesis, because the netlist has none of its own. gate-sim
# builds the top at those values, and gate-reset hands them to the unit's
# testbench.
GATE_TEST    ?= first_proof
GATE_SEED    ?= 1
GATE_NETLIST  = $(call SYNTH_NETLIST,$(UNIT))
ASAP7_MODELS  = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
BAT_PARAMS   ?=
GATE_RESET_PARAMS = $(if $(strip $(BAT_PARAMS)), \
                      $(shell printf -- '-P$(UNIT)_reset_tb.%s=%s ' $(BAT_PARAMS)))

gate-sim:
	VERILATOR="$(VERILATOR)" VERILATOR_FLAGS="$(VERILATOR_FLAGS)" FLOW_HOME=$(FLOW_HOME) \
	  BAT_PARAMS="$(BAT_PARAMS)" syn/gate_sim.sh $(UNIT) $(GATE_NETLIST) $(GATE_TEST) $(GATE_SEED)

gate-reset:
	mkdir -p build/gate_$(UNIT)
	iverilog -g2012 $(GATE_RESET_PARAMS) -o build/gate_$(UNIT)/reset.vvp rtl/bat_pkg.sv \
	  dv/gate/bat_gate_reset_check.sv dv/gate/$(UNIT)_reset_tb.sv $(GATE_NETLIST) \
	  $$(cat dv/macros/macros.f) \
	  $(ASAP7_MODELS)/asap7sc7p5t_*_RVT_*.v $(ASAP7_MODELS)/empty.v \
	  > build/gate_$(UNIT)/reset_build.log 2>&1 \
	  || { cat build/gate_$(UNIT)/reset_build.log >&2; exit 1; }
	set -o pipefail; vvp -n build/gate_$(UNIT)/reset.vvp | tee build/gate_$(UNIT)/reset.log
	grep -q '^PASS' build/gate_$(UNIT)/reset.log

clean:
	rm -rf build

FORCE:
