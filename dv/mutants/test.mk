# ============================================================================
# test.mk : mutation draw and run targets
# ============================================================================

.PHONY: mutants mutants-draw mutants-equiv

# enabled rows, two at once unless MUTANTS_JOBS says otherwise
mutants:
	bash dv/mutants/run.sh -j $${MUTANTS_JOBS:-2}

# MUTANTS_ADD rows appended, from MUTANTS_FILE alone when it is set; an
# empty table gets 30
mutants-draw:
	bash dv/mutants/draw.sh $(if $(MUTANTS_FILE),-f $(MUTANTS_FILE)) $(MUTANTS_ADD)

# rows 17, 59, 60 and 64, or MUTANTS_EQUIV_ROWS, eqy and sby on copies under
# build/mutants/equiv
mutants-equiv:
	bash dv/mutants/equiv/run.sh $(MUTANTS_EQUIV_ROWS)
