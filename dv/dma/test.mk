# ============================================================================
# test.mk : alc_dma unit testbench builds and runs
# ============================================================================

# Sources of tb_dma, also built by coverage
DMA_OUT  := $(or $(BUILD),build)/dma
DMA_SRCS := rtl/alc_pkg.sv rtl/alc_fifo.sv rtl/alc_rr_arb.sv rtl/alc_ram_1r1w.sv \
            rtl/alc_dma_rd.sv rtl/alc_dma_wr.sv rtl/alc_dma.sv dv/dma/tb_dma_pkg.sv dv/dma/tb_dma.sv

.PHONY: build-dma test-dma

# Builds tb_dma with 5 and 17 clients, for test-dma and make regress.
build-dma:
	@set -e; out=$(DMA_OUT); mkdir -p $$out; \
	for n in 5 17; do \
	  verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
	    -Irtl --top-module tb_dma -GNUM_CLIENTS=$$n -CFLAGS -O1 \
	    --Mdir $$out/n$$n -o tb_dma $(DMA_SRCS) > $$out/n$$n.build.log 2>&1 \
	    || { tail -n 30 $$out/n$$n.build.log; exit 1; }; \
	done

test-dma: build-dma
	@set -e; out=$(DMA_OUT); \
	fail=0; \
	for n in 5 17; do \
	  for args in "+TEST=random +SEED=1" "+TEST=random +SEED=2" "+TEST=random +SEED=3" \
	              "+TEST=throughput" "+TEST=stall" "+TEST=hold" "+TEST=late_write" \
	              "+TEST=write_gap"; do \
	    log=$$out/n$$n.$$(echo $$args | sed 's/+TEST=//; s/ +SEED=/_/').log; \
	    if $$out/n$$n/tb_dma $$args > $$log 2>&1 && grep -q '^PASS' $$log; then \
	      grep -E '^(PASS|read throughput|write throughput|latency|random seed|assertions off)' $$log; \
	    else \
	      tail -n 20 $$log; echo "FAIL tb_dma $$args clients $$n"; fail=1; \
	    fi; \
	  done; \
	done; \
	exit $$fail
