# ============================================================================
# seed_cases.mk : seed case runs shared by the unit tests
# ============================================================================

# Runs the seed cases $(3) of area $(1), with logs in folder $(2). Each case
# is NAME:FIELDS, the fields are read into the shell variables named in $(4),
# and $(5) is the command of one run. A case listed as $(1)/NAME in the known
# failures does not fail the run. The loop sets fail=1 on a failure and
# leaves the exit to the calling recipe.
define seed_cases
	for case in $(3); do \
	  IFS=: read -r name $(4) <<< "$$case"; log=$(2)/$$name.log; \
	  if $(5) > $$log 2>&1 && grep -q '^PASS' $$log; then \
	    echo "PASS $(1) $$name"; \
	    if grep -qx "$(1)/$$name" $(KNOWN_FAIL); then \
	      echo "note: $(1) $$name passes but is listed in $(KNOWN_FAIL)"; fi; \
	  elif grep -qx "$(1)/$$name" $(KNOWN_FAIL); then \
	    echo "known failure: $(1) $$name (see $$log)"; grep -m 1 'ERROR\|Error\|FAIL' $$log || true; \
	  else \
	    tail -n 20 $$log; echo "FAIL $(1) $$name"; fail=1; \
	  fi; \
	done
endef
