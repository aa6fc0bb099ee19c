# ============================================================================
# test.mk : fail-fast runs of the slice testbenches
# ============================================================================

.PHONY: test-mutkill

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
