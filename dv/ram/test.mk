# ============================================================================
# test.mk : RAM wrapper tests, behavioural and ASAP7 macro builds
# ============================================================================

.PHONY: test-ram

test-ram:
	@set -e; out=$(or $(BUILD),build)/ram; mkdir -p $$out; \
	src="rtl/alc_ram_1rw.sv rtl/alc_ram_1r1w.sv rtl/alc_ram_1rw_macro.sv \
	  rtl/alc_ram_1r1w_macro.sv dv/ram/alc_fakeram_model.sv dv/ram/alc_fakeregfile_model.sv \
	  dv/ram/alc_ram_check.sv dv/ram/alc_ram_tb.sv"; \
	for build in behav macro; do \
	  defines=; [ $$build = macro ] && defines=+define+ALC_ASAP7_MACROS; \
	  verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style -Irtl \
	    --top-module alc_ram_tb $$defines -CFLAGS -O2 --Mdir $$out/$$build -o alc_ram_tb \
	    $$src > $$out/$$build.build.log 2>&1 || { tail -n 30 $$out/$$build.build.log; exit 1; }; \
	done; \
	fail=0; \
	for build in behav macro; do \
	  log=$$out/$$build.log; rm -f $$out/$$build.trace; \
	  if $$out/$$build/alc_ram_tb +trace=$$out/$$build.trace > $$log 2>&1 \
	     && grep -q '^PASS' $$log; then \
	    grep -E '^(PASS|ram )' $$log | sed "s/^/$$build: /"; \
	  else \
	    tail -n 20 $$log; echo "FAIL: ram $$build build"; fail=1; \
	  fi; \
	done; \
	if [ $$fail -eq 0 ]; then \
	  sort $$out/behav.trace > $$out/behav.sorted; \
	  sort $$out/macro.trace > $$out/macro.sorted; \
	  if cmp -s $$out/behav.sorted $$out/macro.sorted; then \
	    echo "PASS: ram macro build matches behavioural build read for read"; \
	  else \
	    echo "FAIL: ram macro build differs from behavioural build"; fail=1; \
	  fi; \
	fi; \
	[ $$fail -eq 0 ]
