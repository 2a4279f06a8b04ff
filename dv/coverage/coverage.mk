# Line, branch and functional coverage under the top-level and two-node testbenches

.PHONY: coverage

COVERAGE_BUILDS := large small min max
COVERAGE_DIR := build/coverage
COVERAGE_RESULTS := $(COVERAGE_DIR)/results
VERILATOR_COVERAGE ?= verilator_coverage
PYTHON ?= python3
REQUIRED_TOOLS += $(VERILATOR_COVERAGE) $(PYTHON)

# The test builds carry coverage (TB_COVERAGE in dv/tb/tests.mk), and so do
# the two-node builds, whose rule lives with the multi-node tests. Their runs
# write coverage.dat into the run folder, the simulator's default.
$(foreach b,$(BUILDS),$(eval build/multi_$(b)_n2/Vtb_multi: TB_VERILATOR_FLAGS += $$(TB_COVERAGE_FLAGS)))
$(foreach b,$(BUILDS),$(eval build/multi_$(b)_n2/Vtb_multi: dv/tb/tb_cover.sv dv/coverage/coverage.vlt))

# Runs as test:seed or test: every directed test of the build, the random
# seeds, and the two-node tests but the litmus runs, which take long and add
# nothing
COVERAGE_TOP_large := top_target_throughput_large
COVERAGE_TOP = $(TOP_DIRECTED:%=top_%_$(1)) \
               $(foreach r,$(TOP_RANDOM),top_$(word 1,$(subst :, ,$(r)))_$(1)_s$(word 2,$(subst :, ,$(r)))) \
               $(patsubst %:$(1),top_%_$(1),$(filter %:$(1),$(TOP_DIRECTED_SOME))) $(COVERAGE_TOP_$(1))
COVERAGE_MULTI = $(MULTI_TESTS:%=top_multi_%_$(1)) \
                 $(if $(filter large min,$(1)),$(MULTI_ATOMIC_TESTS:%=top_multi_%_$(1)))

# One run's data: build, folder of its binary, binary, test. A run that make
# test left behind is taken when it passed with the current binary, and the
# test is run again otherwise. Data is kept only from a passing run. A failed
# run leaves a note in failed/, and the build is reported without it.
define coverage_run
COVERAGE_DATA_$(1) += $(COVERAGE_DIR)/$(1)/data/$(4).dat
$(COVERAGE_DIR)/$(1)/data/$(4).dat: $(2)/$(3)
	@mkdir -p $$(@D) $(COVERAGE_DIR)/$(1)/failed
	@rm -f $$@ $(COVERAGE_DIR)/$(1)/failed/$(4)
	@if ! { grep -q '^PASS [a-z0-9_]*:' $(2)/$(4)/run.log && [[ $(2)/$(4)/coverage.dat -nt $(2)/$(3) ]]; } \
	  2> /dev/null; then \
	  echo "coverage $(1): running $(4)"; \
	  timeout --kill-after=30 $(TEST_TIMEOUT) $(MAKE) --no-print-directory -o $(2)/$(3) run-$(4) \
	    > /dev/null 2>&1 || true; \
	fi
	@if grep -q '^PASS [a-z0-9_]*:' $(2)/$(4)/run.log && [[ -f $(2)/$(4)/coverage.dat ]]; then \
	  cp $(2)/$(4)/coverage.dat $$@; \
	else echo "coverage $(1): $(4) failed, see $(2)/$(4)/run.log" | tee $(COVERAGE_DIR)/$(1)/failed/$(4); fi
endef

$(foreach b,$(COVERAGE_BUILDS),$(foreach t,$(call COVERAGE_TOP,$(b)),\
  $(eval $(call coverage_run,$(b),build/tb_$(b),Vtb_top,$(t)))))
$(foreach b,$(COVERAGE_BUILDS),$(foreach t,$(call COVERAGE_MULTI,$(b)),\
  $(eval $(call coverage_run,$(b),build/multi_$(b)_n2,Vtb_multi,$(t)))))

# Merge and report of one build, from the runs that passed. The report is
# written whether or not the build meets the target, and a failed run or
# anything that stops the report fails the runs check.
define coverage_report
$(COVERAGE_DIR)/$(1)/report.txt: $(COVERAGE_DATA_$(1)) dv/coverage/report.py \
                                 dv/coverage/exclusions.txt
	@data=(); for file in $(COVERAGE_DATA_$(1)); do if [[ -f $$$$file ]]; then data+=($$$$file); fi; done; \
	  echo "coverage $(1): $$$${#data[@]} of $(words $(COVERAGE_DATA_$(1))) runs passed"; \
	  [[ $$$${#data[@]} -gt 0 ]]; $(VERILATOR_COVERAGE) --write $$(@D)/merged.dat "$$$${data[@]}"
	@rc=0; $(PYTHON) dv/coverage/report.py lines --build $(1) --files $(RTL_F) \
	  --exclude dv/coverage/exclusions.txt --missed $$(@D)/missed.txt --target 90 \
	  $$(@D)/merged.dat > $$@.new || rc=$$$$?; cat $$@.new; [[ $$$$rc -le 1 ]]
	@mv $$@.new $$@
endef

$(foreach b,$(COVERAGE_BUILDS),$(eval $(call coverage_report,$(b))))

# Checks in the form of make test: an exit code and a log each
COVERAGE_CHECKS := $(foreach b,$(COVERAGE_BUILDS),coverage_$(b)_runs coverage_$(b)) \
                   coverage_points coverage_bins coverage_exclusions
COVERAGE_MERGED := $(COVERAGE_BUILDS:%=$(COVERAGE_DIR)/%/merged.dat)

coverage:
	@rm -rf $(COVERAGE_RESULTS)
	@mkdir -p $(COVERAGE_RESULTS)
	@rm -f $(COVERAGE_MERGED) $(COVERAGE_BUILDS:%=$(COVERAGE_DIR)/%/report.txt)
	@$(MAKE) --no-print-directory $(JOBS) -k $(COVERAGE_CHECKS:%=$(COVERAGE_RESULTS)/%.rc) || true
	@for check in $(COVERAGE_BUILDS:%=coverage_%) coverage_points coverage_bins \
	  coverage_exclusions; do cat $(COVERAGE_RESULTS)/$$check.log 2> /dev/null; echo; done
	@dv/run_tests.sh $(COVERAGE_RESULTS) dv/known_failures.txt $(COVERAGE_CHECKS)

$(COVERAGE_RESULTS)/coverage_%_runs.rc:
	@rc=0; $(MAKE) --no-print-directory -k $(COVERAGE_DIR)/$*/report.txt \
	  > $(COVERAGE_RESULTS)/coverage_$*_runs.log 2>&1 || rc=$$?; \
	  if compgen -G "$(COVERAGE_DIR)/$*/failed/*" > /dev/null; then rc=1; \
	  echo "coverage $*: runs that failed:" $$(ls $(COVERAGE_DIR)/$*/failed) \
	    >> $(COVERAGE_RESULTS)/coverage_$*_runs.log; fi; echo $$rc > $@

# Below target is a failure of its own, which may be listed as known
$(COVERAGE_RESULTS)/coverage_%.rc: $(COVERAGE_RESULTS)/coverage_%_runs.rc
	@rc=0; report=$(COVERAGE_DIR)/$*/report.txt; \
	  if [[ -f $$report ]]; then cp $$report $(@:.rc=.log); grep -q '^PASS coverage_$*:' $$report || rc=1; \
	  else echo "coverage $*: no report, see $(COVERAGE_RESULTS)/coverage_$*_runs.log" > $(@:.rc=.log); rc=1; fi; \
	  echo $$rc > $@

$(COVERAGE_RESULTS)/coverage_points.rc: $(COVERAGE_BUILDS:%=$(COVERAGE_RESULTS)/coverage_%_runs.rc)
	@rc=0; $(PYTHON) dv/coverage/report.py points --files $(RTL_F) --plan doc/verification.rst \
	  $(COVERAGE_MERGED) > $(@:.rc=.log) 2>&1 || rc=$$?; echo $$rc > $@

# Covergroup bins of the testbench, per build, judged on all builds together
$(COVERAGE_RESULTS)/coverage_bins.rc: $(COVERAGE_BUILDS:%=$(COVERAGE_RESULTS)/coverage_%_runs.rc)
	@rc=0; $(PYTHON) dv/coverage/report.py bins --unhit dv/coverage/README.rst \
	  $(join $(COVERAGE_BUILDS:%=%=),$(COVERAGE_MERGED)) > $(@:.rc=.log) 2>&1 || rc=$$?; \
	  echo $$rc > $@

$(COVERAGE_RESULTS)/coverage_exclusions.rc: $(COVERAGE_BUILDS:%=$(COVERAGE_RESULTS)/coverage_%_runs.rc)
	@rc=0; $(PYTHON) dv/coverage/report.py exclusions --files $(RTL_F) \
	  --exclude dv/coverage/exclusions.txt $(join $(COVERAGE_BUILDS:%=%=),$(COVERAGE_MERGED)) \
	  > $(@:.rc=.log) 2>&1 || rc=$$?; \
	  echo $$rc > $@
