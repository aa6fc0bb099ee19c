# ============================================================================
# test.mk : csr and jobq unit tests
# ============================================================================

# Seed cases of make regress: name, test and seed. A case listed as
# ctrl/NAME in the known failures does not fail the target.
#
# prio_seed1079 no longer replays the run it was kept for, in which no ring 0
# job overtook a waiting ring 3 job. Each process of tb_ctrl now draws from a
# stream of its own, so the seed gives other jobs and core lengths.
CTRL_SEED_CASES := prio_seed1079:prio:1079

# Folder, tests and sources of tb_ctrl. coverage builds the same sources.
CTRL_OUT   = $(BUILD)/ctrl
CTRL_TESTS = regs ring0 reject addrend profswap cfull cwerr descerr abort abortdone prio midreset stale
CTRL_RTL   = rtl/alc_pkg.sv rtl/alc_fifo.sv rtl/alc_rr_arb.sv rtl/alc_ram_1rw.sv rtl/alc_ram_1r1w.sv \
  rtl/alc_rem.sv rtl/alc_gcd.sv rtl/alc_csr_prof.sv rtl/alc_csr_ring.sv rtl/alc_csr.sv rtl/alc_jobq_fetch.sv \
  rtl/alc_jobq_valid_ends.sv rtl/alc_jobq_valid.sv rtl/alc_jobq_cmpl.sv rtl/alc_jobq.sv
CTRL_TB    = dv/tb/tb_stream_pkg.sv dv/tb/tb_axil_if.sv dv/ctrl/tb_ctrl_axil_pkg.sv dv/ctrl/tb_ctrl_mem.sv \
  dv/ctrl/tb_ctrl_core.sv dv/ctrl/tb_ctrl.sv

.PHONY: build-ctrl test-ctrl

# Builds tb_ctrl, for test-ctrl and make regress. The runs take seconds, so
# the C++ is compiled without optimization, which cuts the build from about
# 300 to 70 CPU-seconds.
build-ctrl:
	@mkdir -p $(CTRL_OUT)
	@$(VERILATOR) --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
	  -CFLAGS -O0 --top-module tb_ctrl -Irtl -Idv/ctrl --Mdir $(CTRL_OUT)/obj \
	  -o ../Vtb_ctrl $(CTRL_RTL) $(CTRL_TB) >$(CTRL_OUT)/build.log 2>&1 || \
	  { tail -n 40 $(CTRL_OUT)/build.log; echo "FAIL test-ctrl: build"; exit 1; }

test-ctrl: build-ctrl
	@fail=0; for t in $(CTRL_TESTS); do \
	  $(CTRL_OUT)/Vtb_ctrl +TEST=$$t +verilator+seed+7 >$(CTRL_OUT)/$$t.log 2>&1 || fail=1; \
	  grep -E "^(PASS|FAIL)" $(CTRL_OUT)/$$t.log || { echo "FAIL $$t: no verdict"; \
	    tail -n 20 $(CTRL_OUT)/$$t.log; fail=1; }; \
	done; \
	$(call seed_cases,ctrl,$(CTRL_OUT),$(CTRL_SEED_CASES),test seed,$(CTRL_OUT)/Vtb_ctrl +TEST=$$test +verilator+seed+$$seed); \
	exit $$fail
