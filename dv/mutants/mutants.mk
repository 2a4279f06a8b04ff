# Mutation runs over the table rows of the units whose own tests pass

MUTANT_UNITS ?= dispatch address_pipes dtlb load_queue store_queue ordering predictor dcache miss_unit \
                store_drain atomics
MUTANT_JOBS ?= $(shell nproc)
MUTANT_TIMEOUT ?= 1800

.PHONY: mutants

mutants:
	dv/mutants/run.sh -j $(MUTANT_JOBS) -t $(MUTANT_TIMEOUT) -u "$(MUTANT_UNITS)"

# One row, for example make mutant-m007
mutant-m%:
	dv/mutants/run.sh -t $(MUTANT_TIMEOUT) m$*
