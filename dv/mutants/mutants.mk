# =============================================================================
# mutants.mk : equivalence proofs of surviving mutants
# =============================================================================

MUTANT_PROOFS ?=

.PHONY: mutant-proofs

# Outside CI, see dv/mutants/README.rst for the run time of each proof.
mutant-proofs:
	TMPDIR=/tmp python3 dv/mutants/osd_mutant_eqy.py $(MUTANT_PROOFS)
