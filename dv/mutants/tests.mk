# Equivalence proofs of planted faults, one script per row in dv/mutants/equiv

MUTANT_PROOFS := $(patsubst dv/mutants/equiv/%.sh,%,$(wildcard dv/mutants/equiv/m[0-9]*.sh))
MUTANT_PROOF_TIMEOUT ?= 3600

.PHONY: mutant-proofs $(MUTANT_PROOFS:%=mutant-proof-%)

mutant-proofs: $(MUTANT_PROOFS:%=mutant-proof-%)

$(MUTANT_PROOFS:%=mutant-proof-%): mutant-proof-%:
	@timeout --kill-after=30 $(MUTANT_PROOF_TIMEOUT) dv/mutants/equiv/$*.sh

# The proofs take about half an hour of CPU each, so they run outside make
# mutants. A finished proof is recorded in dv/mutants/proved.tsv with the
# fingerprint of its sources, and the summary of make mutants takes a surviving
# row as proved only when that fingerprint matches the tree.
