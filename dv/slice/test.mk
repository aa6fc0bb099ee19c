# ============================================================================
# test.mk : slice unit testbenches (alc_derm, alc_enc_acc, alc_enc, alc_out)
# ============================================================================

SLICE_OUT := $(or $(BUILD),build)/slice

.PHONY: build-slice test-slice

# Builds tb_derm and tb_encout, for test-slice and make regress.
build-slice:
	@set -e; out=$(SLICE_OUT); mkdir -p $$out; \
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
	done

test-slice: build-slice
	@set -e; out=$(SLICE_OUT); \
	fail=0; \
	for tb in derm encout; do \
	  log=$$out/tb_$$tb.log; \
	  if timeout 300 $$out/$$tb/tb_$$tb > $$log 2>&1 && grep -q '^PASS' $$log; then \
	    grep '^PASS' $$log; \
	  else \
	    grep -E '^(ERROR|FAIL)' $$log | head -n 20; echo "FAIL tb_$$tb"; fail=1; \
	  fi; \
	done; \
	exit $$fail
