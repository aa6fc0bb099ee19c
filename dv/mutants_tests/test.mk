# ============================================================================
# test.mk : fail-fast runs of the slice testbenches
# ============================================================================

.PHONY: test-mutkill test-mutkill-top

# Same builds as test-slice. Each run stops at the first error it reports.
test-mutkill:
	@set -e; out=$(or $(BUILD),build)/mutants/mutkill; mkdir -p $$out; \
	model="$$(ls dv/model/*.c | grep -v '_test\.c$$') dv/slice/tb_slice_dpi.c"; \
	common="rtl/alc_pkg.sv rtl/alc_fifo.sv rtl/alc_ram_1r1w.sv dv/model/alc_dpi_pkg.sv"; \
	derm="$$common rtl/alc_derm_ctrl.sv rtl/alc_derm_unpack.sv rtl/alc_derm_sum.sv \
	  rtl/alc_derm_depuncture.sv rtl/alc_derm.sv dv/slice/tb_derm.sv"; \
	encout="$$common rtl/alc_perm.sv rtl/alc_crc.sv rtl/alc_enc_acc.sv rtl/alc_enc.sv \
	  rtl/alc_out.sv dv/slice/tb_encout.sv"; \
	for tb in derm encout; do \
	  eval srcs=\$$$$tb; \
	  verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
	    -Irtl --top-module tb_$$tb -CFLAGS "-O1 -I$(CURDIR)/dv/model" \
	    --Mdir $$out/$$tb -o tb_$$tb $$srcs $$model > $$out/$$tb.build.log 2>&1 \
	    || { tail -n 30 $$out/$$tb.build.log; echo "FAIL tb_$$tb build"; exit 1; }; \
	done; \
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
