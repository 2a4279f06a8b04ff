# Equivalence proofs of planted faults, one script per row in dv/mutants/equiv

MUTANT_PROOFS := $(patsubst dv/mutants/equiv/%.sh,%,$(wildcard dv/mutants/equiv/m[0-9]*.sh))
MUTANT_PROOF_TIMEOUT ?= 3600

.PHONY: mutant-proofs mutant-proof-results $(MUTANT_PROOFS:%=mutant-proof-%)

mutant-proofs: $(MUTANT_PROOFS:%=mutant-proof-%)

$(MUTANT_PROOFS:%=mutant-proof-%): mutant-proof-%:
	@timeout --kill-after=30 $(MUTANT_PROOF_TIMEOUT) dv/mutants/equiv/$*.sh

# The summary of make mutants takes a surviving row as proved only from a
# result of its proof on the same sources, so the proofs run with the rows.
# A failed proof does not stop make here, because the summary reports it.
mutants: mutant-proof-results

mutant-proof-results:
	@mkdir -p build/equiv
	@for id in $(MUTANT_PROOFS); do \
	  timeout --kill-after=30 $(MUTANT_PROOF_TIMEOUT) dv/mutants/equiv/$$id.sh > build/equiv/$$id.log 2>&1 \
	    || echo "mutants: proof of $$id did not end in a proof, see build/equiv/$$id.log"; \
	done
