# ============================================================================
# test.mk : SymbiYosys proofs and their Verilator replay
# ============================================================================

.PHONY: formal formal-deep

# The proofs run side by side, each with two engines, and are judged after
# all have ended. FORMAL_SERIAL=1 runs them one after the other, for a
# machine shared with other work.
FORMAL_PROOFS := fifo skid rr_arb core_ctrl dma_wr dma_rd_short dma_rd_long jobq jobq_port csr
FORMAL_SERIAL ?= 0

# yosys-slang has no $onehot0, so the formal copy of the RTL spells it out
# with an equivalent expression. Nothing else in the copy changes. The sby
# files name the copy by its path under build/formal.
formal:
	@set -e; out=$(or $(BUILD),build)/formal; mkdir -p $$out/src $$out/sim; \
	[ "$$out" = build/formal ] || { echo "FAIL formal: sby files expect build/formal"; exit 1; }; \
	for f in rtl/*.sv rtl/*.svh; do \
	  sed "s/\$$onehot0(\([A-Za-z_][A-Za-z_0-9]*\))/((\1 \& (\1 - 1'b1)) == '0)/g" \
	    $$f > $$out/src/$$(basename $$f); \
	done; \
	fail=0; \
	for p in $(FORMAL_PROOFS); do \
	  ( start=$$(date +%s); \
	    TMPDIR=/tmp timeout 1000 sby -f -j 2 --prefix $$out/$$p dv/formal/$$p.sby > $$out/$$p.log 2>&1 || true; \
	    echo "$$(( $$(date +%s) - start ))" > $$out/$$p.time ) & \
	  if [ "$(FORMAL_SERIAL)" = 1 ]; then wait; fi; \
	done; \
	wait; \
	for p in $(FORMAL_PROOFS); do \
	  if grep -q 'DONE (PASS' $$out/$$p.log \
	     && ! grep -qE 'DONE \((FAIL|ERROR|UNKNOWN|TIMEOUT)' $$out/$$p.log; then \
	    echo "PASS formal $$p ($$(cat $$out/$$p.time) s)"; \
	  else \
	    grep -E 'failed|ERROR|UNKNOWN|TIMEOUT|rror:' $$out/$$p.log | tail -n 8; \
	    echo "FAIL formal $$p ($$(cat $$out/$$p.time 2>/dev/null) s)"; fail=1; \
	  fi; \
	done; \
	for t in fifo skid rr_arb core_ctrl dma_rd dma_wr jobq csr; do \
	  dma="rtl/alc_pkg.sv rtl/alc_fifo.sv rtl/alc_rr_arb.sv"; \
	  case $$t in \
	    fifo) srcs="rtl/alc_fifo.sv";; \
	    skid) srcs="rtl/alc_skid.sv";; \
	    rr_arb) srcs="rtl/alc_rr_arb.sv";; \
	    core_ctrl) srcs="rtl/alc_pkg.sv rtl/alc_core_ctrl.sv";; \
	    dma_rd) srcs="$$dma rtl/alc_ram_1r1w.sv rtl/alc_dma_rd.sv";; \
	    dma_wr) srcs="$$dma rtl/alc_dma_wr.sv";; \
	    jobq) srcs="$$dma rtl/alc_ram_1r1w.sv rtl/alc_rem.sv rtl/alc_gcd.sv rtl/alc_jobq_fetch.sv \
	      rtl/alc_jobq_valid_ends.sv rtl/alc_jobq_valid.sv rtl/alc_jobq_cmpl.sv rtl/alc_jobq.sv \
	      rtl/alc_skid.sv rtl/alc_shared_disp.sv dv/formal/alc_fv_jobq_slice.sv";; \
	    csr) srcs="rtl/alc_pkg.sv rtl/alc_ram_1rw.sv rtl/alc_csr_prof.sv rtl/alc_csr_ring.sv rtl/alc_csr.sv";; \
	  esac; \
	  log=$$out/sim/$$t.log; \
	  if verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
	       -Irtl -Idv/formal --top-module tb_fv_$$t -CFLAGS -O1 --Mdir $$out/sim/$$t -o tb \
	       $$srcs dv/formal/alc_fv_$$t.sv dv/formal/tb_fv_$$t.sv > $$out/sim/$$t.build.log 2>&1 \
	     && timeout 120 $$out/sim/$$t/tb > $$log 2>&1 && grep -q '^PASS' $$log; then \
	    grep '^PASS' $$log; \
	  else \
	    tail -n 20 $$out/sim/$$t.build.log $$log 2>/dev/null | tail -n 20; \
	    echo "FAIL tb_fv_$$t"; fail=1; \
	  fi; \
	done; \
	exit $$fail

# The exactly-once proof with two rings, the covers that fill the
# completion ring and reach two higher-ring dispatches ahead of a watched
# descriptor, the port proofs at two rings and of the job bound, and the
# unbounded alc_dma read proofs run longer than CI allows, so they have
# their own target. The groups run one after the other, and a group with an
# empty list is left out.
JOBQ_DEEP_TASKS      := rings wrap prio_cover
JOBQ_PORT_DEEP_TASKS := bound rings
DMA_DEEP_PROOFS      := dma_rd_short dma_rd_long

formal-deep:
	@set -e; out=$(or $(BUILD),build)/formal; mkdir -p $$out/src; \
	[ "$$out" = build/formal ] || { echo "FAIL formal-deep: sby files expect build/formal"; exit 1; }; \
	for f in rtl/*.sv rtl/*.svh; do \
	  sed "s/\$$onehot0(\([A-Za-z_][A-Za-z_0-9]*\))/((\1 \& (\1 - 1'b1)) == '0)/g" \
	    $$f > $$out/src/$$(basename $$f); \
	done; \
	start=$$(date +%s); \
	if [ -n "$(strip $(JOBQ_DEEP_TASKS))" ]; then \
	  TMPDIR=/tmp timeout 5700 sby -f -j 2 --prefix $$out/jobq dv/formal/jobq.sby $(JOBQ_DEEP_TASKS) \
	    > $$out/jobq_deep.log 2>&1 || true; \
	fi; \
	if [ -n "$(strip $(JOBQ_PORT_DEEP_TASKS))" ]; then \
	  TMPDIR=/tmp timeout 5700 sby -f -j 2 --prefix $$out/jobq_port dv/formal/jobq_port.sby \
	    $(JOBQ_PORT_DEEP_TASKS) > $$out/jobq_port_deep.log 2>&1 || true; \
	fi; \
	echo "formal-deep: sby ran $$(( $$(date +%s) - start )) s"; \
	for p in $(DMA_DEEP_PROOFS); do \
	  TMPDIR=/tmp timeout 2000 sby -f --prefix $$out/$$p dv/formal/$$p.sby prove \
	    > $$out/$${p}_deep.log 2>&1 || true; \
	done; \
	fail=0; \
	for task in $(addprefix jobq:,$(JOBQ_DEEP_TASKS)) $(addprefix jobq_port:,$(JOBQ_PORT_DEEP_TASKS)); do \
	  p=$${task%%:*}; t=$${task#*:}; log=$$out/$${p}_deep.log; \
	  if grep -q "$${p}_$$t\] DONE (PASS" $$log; then \
	    secs=$$(grep -h "$${p}_$$t\] summary: Elapsed clock" $$log | sed 's/.*(\([0-9]*\))$$/\1/'); \
	    echo "PASS formal-deep $$p $$t ($$secs s)"; \
	  else \
	    grep -E "$${p}_$$t\].*(failed|ERROR|UNKNOWN|TIMEOUT|rror:)" $$log | tail -n 8; \
	    echo "FAIL formal-deep $$p $$t"; fail=1; \
	  fi; \
	done; \
	for p in $(DMA_DEEP_PROOFS); do \
	  log=$$out/$${p}_deep.log; \
	  if grep -q "$${p}_prove\] DONE (PASS" $$log; then \
	    secs=$$(grep -h "$${p}_prove\] summary: Elapsed clock" $$log | sed 's/.*(\([0-9]*\))$$/\1/'); \
	    echo "PASS formal-deep $$p prove ($$secs s)"; \
	  else \
	    grep -E "failed|ERROR|UNKNOWN|TIMEOUT|rror:" $$log | tail -n 8; \
	    echo "FAIL formal-deep $$p prove"; fail=1; \
	  fi; \
	done; \
	exit $$fail
