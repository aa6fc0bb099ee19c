# ============================================================================
# test.mk : alc_siso unit testbenches
# ============================================================================

SISO_OUT := $(or $(BUILD),build)/siso

.PHONY: build-siso test-siso

# Builds tb_siso and tb_acs_spread, for test-siso and make regress.
build-siso:
	mkdir -p $(SISO_OUT)
	verilator --binary --timing --assert --timescale 1ns/1ps -j 2 -Irtl \
	  --top-module tb_siso -Mdir $(SISO_OUT)/obj -o tb_siso \
	  -CFLAGS "-O2 -I$(CURDIR)/dv/model" \
	  rtl/alc_lint.vlt rtl/alc_pkg.sv rtl/alc_ram_1rw.sv rtl/alc_ram_1r1w.sv \
	  rtl/alc_fifo.sv rtl/alc_acs.sv rtl/alc_ext.sv rtl/alc_siso_fwd.sv rtl/alc_siso_acq.sv \
	  rtl/alc_siso_bound.sv rtl/alc_siso.sv \
	  dv/model/alc_dpi_pkg.sv dv/siso/tb_siso_ref_pkg.sv dv/siso/tb_siso_bench.sv \
	  dv/siso/tb_siso_random.sv dv/siso/tb_siso_model.sv dv/siso/tb_siso.sv \
	  dv/model/alc_model.c dv/model/alc_decode.c dv/model/alc_dpi.c
	verilator --binary --timing --assert --timescale 1ns/1ps -j 2 -Irtl \
	  --top-module tb_acs_spread -Mdir $(SISO_OUT)/spread -o tb_acs_spread \
	  rtl/alc_lint.vlt rtl/alc_pkg.sv rtl/alc_acs.sv dv/siso/tb_acs_spread.sv

# The spread test passes when the simulation stops on a_acs_spread.
test-siso: build-siso
	$(SISO_OUT)/obj/tb_siso
	if $(SISO_OUT)/spread/tb_acs_spread > $(SISO_OUT)/spread.log 2>&1; then \
	  cat $(SISO_OUT)/spread.log; echo "FAIL alc_acs spread: simulation ended without error"; exit 1; \
	elif grep -q "a_acs_spread" $(SISO_OUT)/spread.log; then \
	  echo "PASS alc_acs spread assertion fires"; \
	else \
	  cat $(SISO_OUT)/spread.log; echo "FAIL alc_acs spread: stopped for another reason"; exit 1; \
	fi
