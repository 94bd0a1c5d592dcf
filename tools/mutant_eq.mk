# =============================================================================
# mutant_eq.mk : equivalence runs of the waived mutants
# =============================================================================

MUTANT_EQ_RECORD ?= dv/mutants/equivalence.txt

# Rewrites the record of the waivers, which the mutant run reads.
mutants-equivalence:
	bash tools/mutant_eq.sh $(BUILD)/mutant_eq $(MUTANT_EQ_RECORD) $(MUTANT_EQ_RUNS)
