# =============================================================================
# formal.mk : SymbiYosys proofs of the burst sequencer
# =============================================================================

FORMAL_PROOFS := fill_reduced grant_order grant_progress table_forward table_apb_meet ctx

.PHONY: formal

formal:
	@dv/formal/run_formal.sh $(BUILD)/formal $(FORMAL_PROOFS)
