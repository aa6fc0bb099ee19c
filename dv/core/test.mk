# ============================================================================
# test.mk : alc_perm and alc_core unit testbench builds and runs
# ============================================================================

# abort_window and abort_window_crc sweep the abort cycle of one half over
# fixed windows around events seen on the core's ports (doc/verification.rst,
# section 3), so they need no seed case to reach them.

# Seed cases of make regress: name, build, test and seed. A case listed as
# core/NAME in the known failures does not fail the target.
CORE_SEED_CASES := abort_seed1062:c512:abort:1062 abort_seed1063:c512:abort:1063 \
                   abort_seed1042:c512:abort:1042

# Sources of tb_core, also built by coverage
CORE_OUT := $(or $(BUILD),build)/core
CORE_RTL := rtl/alc_lint.vlt rtl/alc_pkg.sv rtl/alc_fifo.sv rtl/alc_ram_1rw.sv rtl/alc_ram_1r1w.sv \
            rtl/alc_perm.sv rtl/alc_crc.sv rtl/alc_core_crc.sv rtl/alc_core_fetch.sv rtl/alc_core_ctrl.sv \
            rtl/alc_acs.sv rtl/alc_ext.sv rtl/alc_siso_fwd.sv rtl/alc_siso_acq.sv \
            rtl/alc_siso_bound.sv rtl/alc_siso.sv rtl/alc_core.sv
CORE_TB  := dv/model/alc_dpi_pkg.sv dv/core/core_tb_if.sv dv/core/core_tb_pkg.sv dv/core/tb_core.sv

# Builds tb_core for each couple count in $(1) under $$out, linked with the
# model library that build-core leaves there.
define core_build
	lib=$$(cd $$out/model && pwd)/libalc_model.a; \
	for m in $(1); do \
	  verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style -Irtl \
	    --top-module tb_core -GMAX_COUPLES=$$m -CFLAGS -O1 --Mdir $$out/c$$m -o tb_core \
	    $(CORE_RTL) $(CORE_TB) $$lib \
	    > $$out/c$$m.build.log 2>&1 || { tail -n 30 $$out/c$$m.build.log; exit 1; }; \
	done
endef

.PHONY: build-core build-core-2048 test-core

# Builds the model library, tb_perm and tb_core with 512 and 2048 couples,
# for test-core and make regress. CORE_SIZES picks the tb_core builds.
CORE_SIZES ?= 512 2048

build-core:
	@set -e; out=$(CORE_OUT); mkdir -p $$out/model; \
	for c in alc_model alc_decode alc_dpi; do \
	  gcc -O2 -fPIC -Idv/model -c dv/model/$$c.c -o $$out/model/$$c.o; \
	done; \
	ar rcs $$out/model/libalc_model.a $$out/model/*.o; \
	verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style -Irtl \
	  --top-module tb_perm -CFLAGS -O1 --Mdir $$out/perm -o tb_perm \
	  rtl/alc_lint.vlt rtl/alc_pkg.sv rtl/alc_perm.sv dv/core/tb_perm.sv \
	  > $$out/perm.build.log 2>&1 || { tail -n 30 $$out/perm.build.log; exit 1; }; \
	$(call core_build,$(CORE_SIZES))

# Builds tb_core with 2048 couples alone, for the first 2048-couple run of
# test-core with TB_STOP=1. The model library of build-core must be in place.
build-core-2048:
	@set -e; out=$(CORE_OUT); \
	$(call core_build,2048)

# With TB_STOP=1, as in the mutant runs, no run is started after the first
# failure, and tb_core with 2048 couples is built only when its first run is
# reached.
test-core: CORE_SIZES = $(if $(filter 1,$(TB_STOP)),512,512 2048)
test-core: build-core
	@set -e; out=$(CORE_OUT); \
	fail=0; made="$(CORE_SIZES)"; \
	for run in "perm/tb_perm +seed=1" "perm/tb_perm +seed=2" \
	           "c512/tb_core +test=small +seed=1" "c512/tb_core +test=small +seed=2" \
	           "c512/tb_core +test=reset +seed=4" \
	           "c512/tb_core +test=crc +seed=5" "c512/tb_core +test=abort +seed=6" \
	           "c512/tb_core +test=abort_window +seed=11" \
	           "c512/tb_core +test=abort_window_crc +seed=12" \
	           "c2048/tb_core +test=large +seed=3" "c2048/tb_core +test=crc +seed=9" \
	           "c2048/tb_core +test=cycles +seed=7"; do \
	  case $$run in c2048/*) \
	    case " $$made " in *" 2048 "*) ;; *) \
	      $(MAKE) --no-print-directory -s build-core-2048 || { fail=1; break; }; \
	      made="$$made 2048" ;; esac ;; esac; \
	  log=$$out/$$(echo $$run | tr -c 'a-z0-9' '_').log; \
	  if $$out/$$run > $$log 2>&1 && grep -q '^PASS' $$log; then \
	    grep -E '^(PASS|dvb752_rate13: half-iteration|budget|cycles|aborts|windows|[0-9]+ jobs passed)' $$log; \
	  else \
	    tail -n 20 $$log; echo "FAIL $$run"; fail=1; \
	  fi; \
	  if [ $$fail -eq 1 ] && [ "$(TB_STOP)" = 1 ]; then break; fi; \
	done; \
	if [ $$fail -eq 0 ] || [ "$(TB_STOP)" != 1 ]; then \
	  $(call seed_cases,core,$$out,$(CORE_SEED_CASES),build test seed,$$out/$$build/tb_core +test=$$test +seed=$$seed); \
	fi; \
	exit $$fail
