# Saltpan-LSU build, test and sign-off targets

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all
.DELETE_ON_ERROR:
.SECONDARY:

NPROC := $(shell nproc)
SEED ?= 1
TEST_TIMEOUT ?= 1800
TEST_BUILD_TIMEOUT ?= 4800

# Builds: parameter sets of the one top
BUILDS := large small min max
BUILD ?= large

PARAMS_large := -GLD_PIPES=2 -GLQ_ENTRIES=72 -GSQ_ENTRIES=56 -GFILL_BUFFERS=16 \
                -GL1_KIB=64 -GL1_WAYS=4 -GWC_ENTRIES=8 -GWB_ENTRIES=4 \
                -GSNOOP_ENTRIES=4 -GPF_ENTRIES=16 -GPF_DEPTH=8 -GPF_FB_MAX=8 \
                -GPF_FB_FREE=2 -GPF_QUEUE=4
PARAMS_small := -GLD_PIPES=1 -GLQ_ENTRIES=24 -GSQ_ENTRIES=16 -GFILL_BUFFERS=8 \
                -GL1_KIB=32 -GL1_WAYS=4 -GWC_ENTRIES=4 -GWB_ENTRIES=2 -GSNOOP_ENTRIES=4 \
                -GPF_ENTRIES=8 -GPF_DEPTH=4 -GPF_FB_MAX=4 -GPF_FB_FREE=1 -GPF_QUEUE=2
PARAMS_min   := -GLD_PIPES=1 -GLQ_ENTRIES=16 -GSQ_ENTRIES=12 -GFILL_BUFFERS=4 \
                -GL1_KIB=16 -GL1_WAYS=2 -GWC_ENTRIES=2 -GWB_ENTRIES=2 -GSNOOP_ENTRIES=2 \
                -GPF_ENTRIES=4 -GPF_DEPTH=2 -GPF_FB_MAX=1 -GPF_FB_FREE=1 -GPF_QUEUE=2
PARAMS_max   := -GLD_PIPES=2 -GLQ_ENTRIES=96 -GSQ_ENTRIES=64 -GFILL_BUFFERS=16 \
                -GL1_KIB=64 -GL1_WAYS=8 -GWC_ENTRIES=8 -GWB_ENTRIES=4 \
                -GSNOOP_ENTRIES=8 -GPF_ENTRIES=32 -GPF_DEPTH=16 -GPF_FB_MAX=8 \
                -GPF_FB_FREE=2 -GPF_QUEUE=8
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
# the test time and -O2 made the runs only a few percent faster. They leave
# out the precompiled header, whose file holds the path of its build folder,
# so that a planted-fault copy can take its unchanged objects from the
# compiler cache.
VERILATOR_NO_PCH := VK_PCH_I_FAST= VK_PCH_I_SLOW= CFG_CXXFLAGS_PCH=-E
VERILATOR_OPT := -CFLAGS -O1 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1 $(VERILATOR_NO_PCH)"
VERILATOR_SIM_FLAGS := $(VERILATOR_FLAGS) --binary --timing $(VERILATOR_OPT)
# The predictor bench's test process comes out as one function of about
# 20 MB, which took one core seven minutes at -O1 and forty seconds at -O0.
# Its runs take a second or two either way, so both of its builds use -O0.
build/unit_mdp/Vtb_mdp build/unit_mdp_short/Vtb_mdp: \
  VERILATOR_SIM_FLAGS := $(VERILATOR_FLAGS) --binary --timing -CFLAGS -O0 \
                         -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 $(VERILATOR_NO_PCH)"
VERILATOR_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

# Second lint
SLANG ?= slang
SLANG_WAIVERS := rtl/lint/slang.f
SLANG_FLAGS := -q -Wextra -Werror --error-limit 0 -F $(SLANG_WAIVERS)

COMMON_MODULES := sp_fifo sp_rr_arb sp_prio_pick sp_onehot_enc sp_ram_1rw
COMMON_F := build/infra/common.f

.PHONY: all ci ci-pool lint test elab tools-check
all: lint test elab

# CI: lint, tests, elaboration, proofs and planted faults in one job pool.
# Make starts jobs in the order of the prerequisites, so the shared test
# builds go first, then the longer single jobs (elaboration, proofs and the
# planted-fault rows), and the many short test runs fill the pool behind
# them. Coverage follows, because it merges the data that the test runs leave,
# and then the four-state runs, each on one core.
ci:
	@rc=0; $(MAKE) --no-print-directory -k ci-pool || rc=1; \
	  mkdir -p $(CI_STAGE_RESULTS); start=$$(date +%s); TIMEFORMAT='%R %U %S'; \
	  { time $(MAKE) --no-print-directory coverage 2>&1 || rc=1; } 2> $(CI_STAGE_RESULTS)/coverage.cpu; \
	  echo "$$start $$(date +%s) $$(< $(CI_STAGE_RESULTS)/coverage.cpu)" \
	    > $(CI_STAGE_RESULTS)/coverage.time; \
	  rm -f $(CI_STAGE_RESULTS)/coverage.cpu; \
	  start=$$(date +%s); \
	  { time $(MAKE) --no-print-directory sim4 SIM4_JOBS=$$(nproc) 2>&1 || rc=1; } 2> $(CI_STAGE_RESULTS)/sim4.cpu; \
	  echo "$$start $$(date +%s) $$(< $(CI_STAGE_RESULTS)/sim4.cpu)" > $(CI_STAGE_RESULTS)/sim4.time; \
	  rm -f $(CI_STAGE_RESULTS)/sim4.cpu; \
	  for stage in $(CI_STAGES); do \
	    [[ $$(cat $(CI_STAGE_RESULTS)/$$stage.rc 2> /dev/null) == 0 ]] || \
	      { echo "ci: $$stage failed, see $(CI_STAGE_RESULTS)/$$stage.log"; rc=1; }; \
	  done; \
	  .ci/times $(RESULTS) $(MUTANT_OUT); exit $$rc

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
# tests share is listed in TEST_PREREQS. It is made once, by a make of its own,
# and is then frozen while its tests run in parallel. A test names the shared
# builds it runs on in TEST_NEEDS_<name> and starts as soon as they are made.
# A test that does not set it waits for every shared build.
TESTS :=
TEST_PREREQS :=
# Patterns of the longest test runs, which the pool starts ahead of the others
# as soon as their builds are made, so that they do not end the run alone
TESTS_FIRST :=
# Patterns of the shared builds that spend longest on one core, which the pool
# starts ahead of the others for the same reason
TEST_BUILDS_FIRST :=
RESULTS := build/results
-include $(wildcard dv/*/tests.mk dv/unit/*/tests.mk)

JOBS := $(if $(findstring -j,$(MAKEFLAGS)),,-j$(NPROC))

# Simulator builds go through the compiler cache when it is installed. The
# cache lives in the build folder, so that every clean clone starts empty.
# The planted-fault copies under build/mutants share it with the test builds,
# because a copy differs from the tree in one line and the objects of every
# generated file that does not change can be reused.
ifeq ($(origin CCACHE),undefined)
CCACHE := $(shell command -v ccache)
endif
COMPILER_CACHE_DIR ?= $(CURDIR)/build/ccache
COMPILER_CACHE_BASE ?= $(CURDIR)
ifneq ($(CCACHE),)
export OBJCACHE := $(CCACHE)
export CCACHE_DIR := $(COMPILER_CACHE_DIR)
export CCACHE_BASEDIR := $(COMPILER_CACHE_BASE)
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
export CCACHE_MAXSIZE := 20G
endif

.PHONY: test-start test-builds FORCE
FORCE:

# Result file of a shared build, and those a test waits for
test_build_rc = $(RESULTS)/builds/$(subst /,+,$(1)).rc
test_needs = $(if $(filter undefined,$(origin TEST_NEEDS_$(1))),$(TEST_PREREQS),$(TEST_NEEDS_$(1)))
test_ready = $(foreach build,$(call test_needs,$(1)),$(call test_build_rc,$(build)))

# Make starts jobs in the order of the prerequisites, so the shared builds
# come first, the longest of them and then those that most tests wait for
TEST_BUILD_COUNTS = $(shell printf '%s\n' $(foreach test,$(TESTS),$(call test_needs,$(test))) \
                      | sort | uniq -c | sort -k1,1nr -k2,2 | awk '{ print $$2 }')
TEST_BUILD_ORDER = $(filter $(TEST_BUILDS_FIRST),$(TEST_BUILD_COUNTS)) \
                   $(filter-out $(TEST_BUILDS_FIRST),$(TEST_BUILD_COUNTS))


test-start:
	@rm -rf $(RESULTS)
	@mkdir -p $(RESULTS)/builds

# Each result file holds the exit code, or "build" when a shared build that the
# test needs failed. The .time file beside it holds the start and end times
# (seconds since the epoch) and the wall, user and system seconds.
$(RESULTS)/builds/%.rc: FORCE | test-start
	@rc=0; start=$$(date +%s); TIMEFORMAT='%R %U %S'; \
	  { time timeout --kill-after=30 $(TEST_BUILD_TIMEOUT) $(MAKE) --no-print-directory $(subst +,/,$*) \
	    > $(@:.rc=.log) 2>&1 || rc=$$?; } 2> $(@:.rc=.cpu); \
	  echo "$$start $$(date +%s) $$(< $(@:.rc=.cpu))" > $(@:.rc=.time); rm -f $(@:.rc=.cpu); \
	  [[ $$rc -eq 0 ]] || echo "test: build $(subst +,/,$*) failed, see $(@:.rc=.log)"; \
	  echo $$rc > $@

# One make per test, for a log and an exit code of its own
$(RESULTS)/%.rc: FORCE | test-start
	@rc=0; start=$$(date +%s); TIMEFORMAT='%R %U %S'; \
	  for build in $(filter $(RESULTS)/builds/%,$^); do \
	    [[ $$(< $$build) == 0 ]] || { rc=build; echo "build failed, see $${build%.rc}.log"; }; \
	  done > $(@:.rc=.log); \
	  if [[ $$rc != build ]]; then \
	    { time timeout --kill-after=30 $(TEST_TIMEOUT) $(MAKE) --no-print-directory \
	      $(addprefix -o ,$(TEST_PREREQS)) run-$* > $(@:.rc=.log) 2>&1 || rc=$$?; } 2> $(@:.rc=.cpu); \
	    echo "$$start $$(date +%s) $$(< $(@:.rc=.cpu))" > $(@:.rc=.time); rm -f $(@:.rc=.cpu); \
	  fi; \
	  echo $$rc > $@

# CI stages
# The CI pool runs with -k and lint, elaboration and the proofs leave an exit
# code each, so that one failed stage still lets every other stage run and
# report before CI fails.
CI_STAGES := lint elab formal
CI_STAGE_RESULTS := $(RESULTS)/stages

ci-pool: test-builds $(CI_STAGES:%=$(CI_STAGE_RESULTS)/%.rc) mutant-rows test mutants

# One CI stage as a make of its own, with a log, an exit code and a .time file
$(CI_STAGE_RESULTS)/%.rc: FORCE | test-start
	@mkdir -p $(@D); rc=0; start=$$(date +%s); TIMEFORMAT='%R %U %S'; \
	  { time $(MAKE) --no-print-directory $* > $(@:.rc=.log) 2>&1 || rc=$$?; } 2> $(@:.rc=.cpu); \
	  echo "$$start $$(date +%s) $$(< $(@:.rc=.cpu))" > $(@:.rc=.time); rm -f $(@:.rc=.cpu); \
	  [[ $$rc -eq 0 ]] || { echo "ci: $* failed, see $(@:.rc=.log)"; tail -20 $(@:.rc=.log); }; \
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

# Each test waits for its shared builds
$(foreach test,$(TESTS),$(eval $(RESULTS)/$(test).rc: $(call test_ready,$(test))))

# The whole test run. It stands after the includes, because make expands a
# rule's prerequisites where the rule is read, and the includes add tests.
test-builds: $(foreach build,$(TEST_BUILD_ORDER),$(call test_build_rc,$(build)))

ifeq ($(JOBS),)
test: test-builds $(patsubst %,$(RESULTS)/%.rc,$(filter $(TESTS_FIRST),$(TESTS)) \
                    $(filter-out $(TESTS_FIRST),$(TESTS)))
	@dv/run_tests.sh $(RESULTS) dv/known_failures.txt $(TESTS)
else
test:
	@$(MAKE) --no-print-directory $(JOBS) test
endif
