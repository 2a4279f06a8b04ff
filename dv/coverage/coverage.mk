# Line and branch coverage of the RTL under the top-level and two-node testbenches

.PHONY: coverage

COVERAGE_BUILDS := large min
COVERAGE_DIR := build/coverage
COVERAGE_RESULTS := $(COVERAGE_DIR)/results
VERILATOR_COVERAGE ?= verilator_coverage
PYTHON ?= python3
REQUIRED_TOOLS += $(VERILATOR_COVERAGE) $(PYTHON)

# Line points count every if, else and case arm. The testbench files are kept
# out by coverage.vlt, and the report reads only the files of the RTL list.
COVERAGE_FLAGS := --coverage-line --coverage-user dv/coverage/coverage.vlt

# The C++ is compiled without optimization, because the compile takes most of
# the time and the runs are short
COVERAGE_FLAGS += -CFLAGS -O0 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

$(COVERAGE_DIR)/%/Vtb_top: $(TB_DEPS) dv/coverage/coverage.vlt dv/coverage/coverage.mk
	@mkdir -p $(@D)
	gcc -O2 -Wall -c dv/model/sp_ref_model.c -o $(@D)/sp_ref_model.o
	$(if $(TB_AXIOM_DEFINE),gcc -O2 -Wall -Idv/model -c $(AXIOM_C) -o $(@D)/sp_axiom.o)
	$(VERILATOR) $(TB_VERILATOR_FLAGS) $(COVERAGE_FLAGS) --Mdir $(@D) -o Vtb_top \
	  --top-module tb_top -Idv/tb $(TB_AXIOM_DEFINE) $(PARAMS_$*) -F $(RTL_F) -F $(MACROS_F) \
	  $(TB_SOURCES) $(abspath $(@D))/sp_ref_model.o \
	  $(if $(TB_AXIOM_DEFINE),$(abspath $(@D))/sp_axiom.o) \
	  > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

# Two nodes over the L2 model, for the snoop paths that one node never sees
$(COVERAGE_DIR)/%_multi/Vtb_multi: $(MULTI_DEPS) dv/coverage/coverage.vlt dv/coverage/coverage.mk
	@mkdir -p $(@D)
	gcc -O2 -Wall -c dv/model/sp_ref_model.c -o $(@D)/sp_ref_model.o
	gcc -O2 -Wall -Idv/model -c $(AXIOM_C) -o $(@D)/sp_axiom.o
	$(VERILATOR) $(TB_VERILATOR_FLAGS) $(COVERAGE_FLAGS) --Mdir $(@D) -o Vtb_multi \
	  --top-module tb_multi -Idv/tb -Idv/multi +define+SP_AXIOM $(PARAMS_$*) -GNODES=2 \
	  -F $(RTL_F) -F $(MACROS_F) $(MULTI_SOURCES) $(abspath $(@D))/sp_ref_model.o \
	  $(abspath $(@D))/sp_axiom.o > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

# Runs as test:seed: every directed test of the build, the random seeds, and
# the multi-node tests but the litmus runs, which take long and add nothing
COVERAGE_RUNS_large := $(TOP_DIRECTED:%=%:1) $(TOP_RANDOM) target_throughput:1 \
                       $(patsubst %:large,%:1,$(filter %:large,$(TOP_DIRECTED_SOME)))
COVERAGE_RUNS_min := $(TOP_DIRECTED:%=%:1) $(TOP_RANDOM) \
                     $(patsubst %:min,%:1,$(filter %:min,$(TOP_DIRECTED_SOME)))
COVERAGE_MULTI_RUNS := $(MULTI_TESTS:%=%:1) $(MULTI_ATOMIC_TESTS:%=%:1)

# One run: build, folder of its binary, binary, test, seed. Its data is kept
# only when the test passed.
define coverage_run
COVERAGE_DATA_$(1) += $(2)/$(4)_s$(5)/coverage.dat
$(2)/$(4)_s$(5)/coverage.dat: $(2)/$(3)
	@rm -rf $$(@D) && mkdir -p $$(@D)
	@echo "coverage $(1): $(3) $(4) seed $(5)"
	@cd $$(@D) && timeout --kill-after=30 $(TEST_TIMEOUT) ../$(3) +test=$(4) +seed=$(5) \
	  $(TB_FENCE_ARG) $(VERILATOR_RUN_FLAGS) +verilator+coverage+file+run.dat > run.log 2>&1 \
	  && grep -q '^PASS $(4):' run.log \
	  || { echo "coverage $(1): $(3) $(4) seed $(5) failed, see $$(@D)/run.log"; exit 1; }
	@mv $$(@D)/run.dat $$@
endef

$(foreach b,$(COVERAGE_BUILDS),$(foreach r,$(COVERAGE_RUNS_$(b)),$(eval $(call coverage_run,$(b),\
  $(COVERAGE_DIR)/$(b),Vtb_top,$(word 1,$(subst :, ,$(r))),$(word 2,$(subst :, ,$(r)))))))
$(foreach b,$(COVERAGE_BUILDS),$(foreach r,$(COVERAGE_MULTI_RUNS),$(eval $(call coverage_run,$(b),\
  $(COVERAGE_DIR)/$(b)_multi,Vtb_multi,$(word 1,$(subst :, ,$(r))),$(word 2,$(subst :, ,$(r)))))))

# Merge and report of one build. The report is written whether or not the
# build meets the target, and anything that stops it fails the runs check.
define coverage_report
$(COVERAGE_DIR)/$(1)/report.txt: $(COVERAGE_DATA_$(1)) dv/coverage/report.py \
                                 dv/coverage/exclusions.txt
	$(VERILATOR_COVERAGE) --write $$(@D)/merged.dat $(COVERAGE_DATA_$(1))
	@rc=0; $(PYTHON) dv/coverage/report.py lines --build $(1) --files $(RTL_F) \
	  --exclude dv/coverage/exclusions.txt --missed $$(@D)/missed.txt --target 90 \
	  $$(@D)/merged.dat > $$@.new || rc=$$$$?; cat $$@.new; [[ $$$$rc -le 1 ]]
	@mv $$@.new $$@
endef

$(foreach b,$(COVERAGE_BUILDS),$(eval $(call coverage_report,$(b))))

# Checks in the form of make test: an exit code and a log each
COVERAGE_CHECKS := $(foreach b,$(COVERAGE_BUILDS),coverage_$(b)_runs coverage_$(b)) \
                   coverage_points coverage_exclusions
COVERAGE_MERGED := $(COVERAGE_BUILDS:%=$(COVERAGE_DIR)/%/merged.dat)

coverage:
	@rm -rf $(COVERAGE_RESULTS)
	@mkdir -p $(COVERAGE_RESULTS)
	@rm -f $(COVERAGE_MERGED) $(COVERAGE_BUILDS:%=$(COVERAGE_DIR)/%/report.txt)
	@$(MAKE) --no-print-directory $(JOBS) -k $(COVERAGE_CHECKS:%=$(COVERAGE_RESULTS)/%.rc) || true
	@for check in $(COVERAGE_BUILDS:%=coverage_%) coverage_points coverage_exclusions; do \
	  cat $(COVERAGE_RESULTS)/$$check.log 2> /dev/null; echo; done
	@dv/run_tests.sh $(COVERAGE_RESULTS) dv/known_failures.txt $(COVERAGE_CHECKS)

$(COVERAGE_RESULTS)/coverage_%_runs.rc:
	@rc=0; $(MAKE) --no-print-directory -k $(COVERAGE_DIR)/$*/report.txt \
	  > $(COVERAGE_RESULTS)/coverage_$*_runs.log 2>&1 || rc=$$?; echo $$rc > $@

# Below target is a failure of its own, which may be listed as known
$(COVERAGE_RESULTS)/coverage_%.rc: $(COVERAGE_RESULTS)/coverage_%_runs.rc
	@rc=0; report=$(COVERAGE_DIR)/$*/report.txt; \
	  if [[ -f $$report ]]; then cp $$report $(@:.rc=.log); grep -q '^PASS coverage_$*:' $$report || rc=1; \
	  else echo "coverage $*: no report, see $(COVERAGE_RESULTS)/coverage_$*_runs.log" > $(@:.rc=.log); rc=1; fi; \
	  echo $$rc > $@

$(COVERAGE_RESULTS)/coverage_points.rc: $(COVERAGE_BUILDS:%=$(COVERAGE_RESULTS)/coverage_%_runs.rc)
	@rc=0; $(PYTHON) dv/coverage/report.py points --files $(RTL_F) --plan doc/verification.rst \
	  $(COVERAGE_MERGED) > $(@:.rc=.log) 2>&1 || rc=$$?; echo $$rc > $@

$(COVERAGE_RESULTS)/coverage_exclusions.rc: $(COVERAGE_BUILDS:%=$(COVERAGE_RESULTS)/coverage_%_runs.rc)
	@rc=0; $(PYTHON) dv/coverage/report.py exclusions --files $(RTL_F) \
	  --exclude dv/coverage/exclusions.txt $(join $(COVERAGE_BUILDS:%=%=),$(COVERAGE_MERGED)) \
	  > $(@:.rc=.log) 2>&1 || rc=$$?; \
	  echo $$rc > $@
