# Saltpan-LSU lint, test and elaboration

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all
.DELETE_ON_ERROR:
.SECONDARY:

NPROC := $(shell nproc)
SEED ?= 1
TEST_TIMEOUT ?= 1800
TEST_BUILD_TIMEOUT ?= 3000

# Builds: parameter sets of the one top
BUILDS := large small min max
BUILD ?= large

PARAMS_large := -GLD_PIPES=2 -GLQ_ENTRIES=72 -GSQ_ENTRIES=56 -GFILL_BUFFERS=16 \
                -GL1_KIB=64 -GL1_WAYS=4 -GWC_ENTRIES=8 -GWB_ENTRIES=4
PARAMS_small := -GLD_PIPES=1 -GLQ_ENTRIES=24 -GSQ_ENTRIES=16 -GFILL_BUFFERS=8 \
                -GL1_KIB=32 -GL1_WAYS=4 -GWC_ENTRIES=4 -GWB_ENTRIES=2
PARAMS_min   := -GLD_PIPES=1 -GLQ_ENTRIES=16 -GSQ_ENTRIES=12 -GFILL_BUFFERS=4 \
                -GL1_KIB=16 -GL1_WAYS=2 -GWC_ENTRIES=2 -GWB_ENTRIES=2
PARAMS_max   := -GLD_PIPES=2 -GLQ_ENTRIES=96 -GSQ_ENTRIES=64 -GFILL_BUFFERS=16 \
                -GL1_KIB=64 -GL1_WAYS=8 -GWC_ENTRIES=8 -GWB_ENTRIES=4
PARAMS := $(PARAMS_$(BUILD))

# Sources
TOP := sp_lsu
RTL_F := rtl/sp_lsu.f
MACROS_F := rtl/macros.f
MACRO_MODELS := $(wildcard rtl/macros/*.sv)
MACRO_NAMES := $(basename $(notdir $(MACRO_MODELS)))
RTL_SOURCES := $(wildcard rtl/*.sv rtl/common/*.sv) $(MACRO_MODELS) $(RTL_F) $(MACROS_F)

# Verilator: assertions on, unknowns randomized at build and at run time
VERILATOR ?= verilator
VLT_WAIVERS := rtl/lint/verilator.vlt
VERILATOR_FLAGS := -Wall --assert --x-assign unique --x-initial unique $(VLT_WAIVERS)
# Simulator builds compile their C++ at -O1, because the builds take most of
# the test time and -O2 made the runs only a few percent faster
VERILATOR_OPT := -CFLAGS -O1 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1"
VERILATOR_SIM_FLAGS := $(VERILATOR_FLAGS) --binary --timing $(VERILATOR_OPT)
VERILATOR_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

# Second lint
SLANG ?= slang
SLANG_WAIVERS := rtl/lint/slang.f
SLANG_FLAGS := -q -Wextra -Werror --error-limit 0 -F $(SLANG_WAIVERS)

COMMON_MODULES := sp_fifo sp_rr_arb sp_prio_pick sp_onehot_enc sp_ram_1rw
COMMON_F := build/infra/common.f

.PHONY: all lint test elab tools-check
all: lint test elab

# Tools the checks need, with more added by tools.mk
REQUIRED_TOOLS := $(VERILATOR) $(SLANG) timeout

tools-check:
	@missing=0; for tool in $(REQUIRED_TOOLS); do \
	  if command -v $$tool > /dev/null; then echo "found $$tool: $$(command -v $$tool)"; \
	  else echo "missing tool: $$tool"; missing=1; fi; \
	done; exit $$missing

# Lint
lint: $(addprefix lint-,$(BUILDS)) lint-common

lint-%: $(RTL_SOURCES) $(VLT_WAIVERS) $(SLANG_WAIVERS)
	@echo "lint $*: verilator"
	$(VERILATOR) --lint-only --quiet-stats $(VERILATOR_FLAGS) --top-module $(TOP) $(PARAMS_$*) \
	  -F $(RTL_F) -F $(MACROS_F)
	@echo "lint $*: slang"
	$(SLANG) $(SLANG_FLAGS) --top $(TOP) $(PARAMS_$*) -F $(RTL_F) -F $(MACROS_F)

# Shared blocks at their own defaults, whether or not the top uses them yet
lint-common: $(RTL_SOURCES) $(VLT_WAIVERS) $(SLANG_WAIVERS)
	@mkdir -p $(dir $(COMMON_F))
	@ls rtl/common/*.sv > $(COMMON_F)
	@for top in $(COMMON_MODULES); do \
	  echo "lint $$top: verilator"; \
	  $(VERILATOR) --lint-only --quiet-stats $(VERILATOR_FLAGS) --top-module $$top -f $(COMMON_F) \
	    -F $(MACROS_F); \
	  echo "lint $$top: slang"; \
	  $(SLANG) $(SLANG_FLAGS) --top $$top -f $(COMMON_F) -F $(MACROS_F); \
	done

# Tests: fragments append names to TESTS and give a rule run-<name> that
# builds and runs one test and exits non-zero on failure. A build that several
# tests share must be listed in TEST_PREREQS, because it is made once up front
# and then frozen while the tests run in parallel.
TESTS :=
TEST_PREREQS :=
RESULTS := build/results
-include $(wildcard dv/*/tests.mk dv/unit/*/tests.mk)

JOBS := $(if $(findstring -j,$(MAKEFLAGS)),,-j$(NPROC))

test:
	@rm -rf $(RESULTS)
	@mkdir -p $(RESULTS)
ifneq ($(strip $(TEST_PREREQS)),)
	@timeout --kill-after=30 $(TEST_BUILD_TIMEOUT) $(MAKE) --no-print-directory $(JOBS) -k \
	  $(TEST_PREREQS) > $(RESULTS)/prereqs.log 2>&1 \
	  || echo "test: some test builds failed, see $(RESULTS)/prereqs.log"
endif
ifneq ($(strip $(TESTS)),)
	@$(MAKE) --no-print-directory $(JOBS) -k $(TESTS:%=$(RESULTS)/%.rc) || true
endif
	@dv/run_tests.sh $(RESULTS) dv/known_failures.txt $(TESTS)

# One make per test, for a log and an exit code of its own
$(RESULTS)/%.rc:
	@rc=0; timeout --kill-after=30 $(TEST_TIMEOUT) $(MAKE) --no-print-directory \
	  $(addprefix -o ,$(TEST_PREREQS)) run-$* > $(RESULTS)/$*.log 2>&1 || rc=$$?; \
	  echo $$rc > $@

# Protocol models, outside CI
-include model/model.mk

# Planted faults, and the formal proofs
-include dv/mutants/mutants.mk
-include dv/formal/formal.mk

# Synthesis tool commands
include tools/tools.mk

# Line and branch coverage
-include dv/coverage/coverage.mk
