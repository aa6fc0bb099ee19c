# ============================================================================
# test.mk : alc_siso unit testbenches
# ============================================================================

# The spread test passes when the simulation stops on a_acs_spread.
.PHONY: test-siso
test-siso:
	mkdir -p build/siso
	verilator --binary --timing --assert --timescale 1ns/1ps -j 2 -Irtl \
	  --top-module tb_siso -Mdir build/siso/obj -o tb_siso \
	  -CFLAGS "-O2 -I$(CURDIR)/dv/model" \
	  rtl/alc_lint.vlt rtl/alc_pkg.sv rtl/alc_ram_1rw.sv rtl/alc_ram_1r1w.sv \
	  rtl/alc_fifo.sv rtl/alc_acs.sv rtl/alc_ext.sv rtl/alc_siso_fwd.sv rtl/alc_siso_acq.sv \
	  rtl/alc_siso_bound.sv rtl/alc_siso.sv \
	  dv/model/alc_dpi_pkg.sv dv/siso/tb_siso_ref_pkg.sv dv/siso/tb_siso_bench.sv \
	  dv/siso/tb_siso_random.sv dv/siso/tb_siso_model.sv dv/siso/tb_siso.sv \
	  dv/model/alc_model.c dv/model/alc_decode.c dv/model/alc_dpi.c
	verilator --binary --timing --assert --timescale 1ns/1ps -j 2 -Irtl \
	  --top-module tb_acs_spread -Mdir build/siso/spread -o tb_acs_spread \
	  rtl/alc_lint.vlt rtl/alc_pkg.sv rtl/alc_acs.sv dv/siso/tb_acs_spread.sv
	build/siso/obj/tb_siso
	if build/siso/spread/tb_acs_spread > build/siso/spread.log 2>&1; then \
	  cat build/siso/spread.log; echo "FAIL alc_acs spread: simulation ended without error"; exit 1; \
	elif grep -q "a_acs_spread" build/siso/spread.log; then \
	  echo "PASS alc_acs spread assertion fires"; \
	else \
	  cat build/siso/spread.log; echo "FAIL alc_acs spread: stopped for another reason"; exit 1; \
	fi
