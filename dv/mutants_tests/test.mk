# ============================================================================
# test.mk : fail-fast runs of the slice testbenches
# ============================================================================

.PHONY: test-mutkill test-mutkill-top

# Same builds as test-slice, in a folder of their own. Each run stops at the
# first error it reports.
MUTKILL_OUT := $(or $(BUILD),build)/mutants/mutkill

test-mutkill:
	$(call slice_build,$(MUTKILL_OUT))
	@out=$(MUTKILL_OUT); \
	fail=0; \
	for tb in derm encout; do \
	  bash dv/mutants_tests/run_fast.sh $$out/$$tb/tb_$$tb $$out/tb_$$tb.log || fail=1; \
	done; \
	exit $$fail

# Same 2-core build and tests as test-top, in list order. The target ends at
# the first failing test, and each run at its first error, so a design that
# never leaves reset fails in seconds instead of at every test's watchdog.
test-mutkill-top: $(or $(BUILD),build)/tb/c2/Vtb_top
	@while read -r name build seed cycles target; do \
	  case "$$name" in ''|\#*) continue;; esac; \
	  [ "$$target" = top ] && [ "$$build" = c2 ] || continue; \
	  grep -qx "top/$$name" dv/known_failures.txt && continue; \
	  RUN_FAST_SECONDS=900 bash dv/mutants_tests/run_fast.sh $(TB_DIR)/c2/Vtb_top \
	    $(TB_DIR)/c2/$$name.log +TEST=$$name +MAX_CYCLES=$$cycles +verilator+seed+$$seed \
	    +verilator+rand+reset+2 +verilator+coverage+file+$(TB_DIR)/c2/$$name.dat \
	    || exit 1; \
	done < $(TB_LIST)
