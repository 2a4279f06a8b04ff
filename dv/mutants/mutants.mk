# Mutation runs over the table rows of the units whose own tests pass

MUTANT_UNITS ?= dispatch address_pipes dtlb load_queue store_queue ordering predictor dcache miss_unit \
                store_drain atomics prefetch
MUTANT_TIMEOUT ?= 1800
MUTANT_TABLE := dv/mutants/table.tsv
MUTANT_OUT := build/mutants

# Rows as id:unit:test
MUTANT_ROWS := $(shell awk -F '\t' '$$1 ~ /^m[0-9]+$$/ { print $$1 ":" $$2 ":" $$9 }' $(MUTANT_TABLE))
MUTANT_SELECTED := $(foreach row,$(MUTANT_ROWS),$(if $(filter $(word 2,$(subst :, ,$(row))),$(MUTANT_UNITS)),$(row)))
mutant_test = $(word 3,$(subst :, ,$(filter $(1):%,$(MUTANT_ROWS))))
mutant_status = $(1:%=$(MUTANT_OUT)/row-%/status)
MUTANT_ENV := MUTANT_TABLE=$(abspath $(MUTANT_TABLE)) MUTANT_OUT=$(abspath $(MUTANT_OUT)) \
              MUTANT_SOURCE=$(abspath $(MUTANT_OUT))/source MUTANT_TIMEOUT=$(MUTANT_TIMEOUT) MUTANT_KEEP=0

.PHONY: mutants mutant-rows mutant-source

# Every row is a job of the calling make, so that the rows share its job pool
# with the tests when both are goals. A row starts once the shared builds of
# its test are made, because its own build reuses their objects, and the
# test's run in make test is the row's unmutated baseline.
mutant-rows: $(call mutant_status,$(foreach row,$(MUTANT_SELECTED),$(word 1,$(subst :, ,$(row)))))

mutants: mutant-rows $(sort $(foreach row,$(MUTANT_SELECTED),$(RESULTS)/$(word 3,$(subst :, ,$(row))).rc))
	@dv/mutants/run.sh -r -b $(RESULTS) -o $(MUTANT_OUT) -u "$(MUTANT_UNITS)"

# One row, for example make mutant-m007
$(foreach row,$(MUTANT_ROWS),$(eval mutant-$(word 1,$(subst :, ,$(row))): \
  $(call mutant_status,$(word 1,$(subst :, ,$(row)))) $(RESULTS)/$(word 3,$(subst :, ,$(row))).rc))
mutant-m%:
	@dv/mutants/run.sh -r -b $(RESULTS) -o $(MUTANT_OUT) m$*

# One snapshot of the tree for all rows of a run
mutant-source:
	@dv/mutants/run.sh --snapshot $(MUTANT_OUT)

# The .time file beside each row's folder holds its start and end times and
# its wall, user and system seconds, as for the tests
$(MUTANT_OUT)/row-%/status: FORCE | mutant-source
	@start=$$(date +%s); TIMEFORMAT='%R %U %S'; \
	  { time $(MUTANT_ENV) dv/mutants/run.sh --job row $* 2>&3 \
	    || echo "mutants: row $* stopped with an error"; } 3>&2 2> $(MUTANT_OUT)/row-$*.cpu; \
	  echo "$$start $$(date +%s) $$(< $(MUTANT_OUT)/row-$*.cpu)" > $(MUTANT_OUT)/row-$*.time; \
	  rm -f $(MUTANT_OUT)/row-$*.cpu

# A row waits for the shared builds of its test, or for the test itself when
# it has none
$(foreach row,$(MUTANT_ROWS),$(eval $(call mutant_status,$(word 1,$(subst :, ,$(row)))): \
  $(or $(call test_ready,$(word 3,$(subst :, ,$(row)))),$(RESULTS)/$(word 3,$(subst :, ,$(row))).rc)))
