# =============================================================================
# mutants.mk : equivalence proofs of surviving mutants
# =============================================================================

MUTANT_PROOFS ?=

.PHONY: mutant-proofs

# Every size of each proof. The mutant stage runs only the smallest, and
# the P = 64 proofs take up to half an hour each.
mutant-proofs:
	TMPDIR=/tmp python3 dv/mutants/osd_mutant_eqy.py $(MUTANT_PROOFS)
