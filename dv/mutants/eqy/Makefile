# ============================================================================
# Makefile : equivalence proofs of the surviving mutants
# ============================================================================

.PHONY: prove

prove:
	./prove.sh $(IDS)
