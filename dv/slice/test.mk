# ============================================================================
# test.mk : slice unit testbenches (alc_derm, alc_enc_acc, alc_enc, alc_out)
# ============================================================================

# Sources of tb_derm and tb_encout, also built by test-mutkill and coverage
SLICE_OUT    := $(or $(BUILD),build)/slice
SLICE_COMMON := rtl/alc_pkg.sv rtl/alc_fifo.sv rtl/alc_ram_1r1w.sv dv/model/alc_dpi_pkg.sv
SLICE_C      := $(sort $(filter-out %_test.c,$(wildcard dv/model/*.c))) dv/slice/tb_slice_dpi.c
SLICE_derm   := $(SLICE_COMMON) rtl/alc_derm_ctrl.sv rtl/alc_derm_unpack.sv rtl/alc_derm_sum.sv \
                rtl/alc_derm_depuncture.sv rtl/alc_derm.sv dv/slice/tb_derm.sv
SLICE_encout := $(SLICE_COMMON) rtl/alc_perm.sv rtl/alc_crc.sv rtl/alc_enc_acc.sv rtl/alc_enc.sv \
                rtl/alc_out.sv dv/slice/tb_encout.sv

# Builds tb_derm and tb_encout in a folder, $(1).
define slice_build
	@set -e; out=$(1); mkdir -p $$out; \
	for tb in derm encout; do \
	  case $$tb in derm) srcs="$(SLICE_derm)" ;; encout) srcs="$(SLICE_encout)" ;; esac; \
	  verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
	    -Irtl --top-module tb_$$tb -CFLAGS "-O1 -I$(CURDIR)/dv/model" \
	    --Mdir $$out/$$tb -o tb_$$tb $$srcs $(SLICE_C) > $$out/$$tb.build.log 2>&1 \
	    || { tail -n 30 $$out/$$tb.build.log; echo "FAIL tb_$$tb build"; exit 1; }; \
	done
endef

.PHONY: build-slice test-slice

# Builds tb_derm and tb_encout, for test-slice and make regress.
build-slice:
	$(call slice_build,$(SLICE_OUT))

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
