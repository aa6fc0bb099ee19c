# ============================================================================
# test.mk : alc_top testbench builds and test runs
# ============================================================================

VERILATOR   ?= verilator
TB_DIR      := $(or $(BUILD),build)/tb
TB_LIST     := dv/tb/tests.list
TB_RTL      := $(if $(wildcard rtl/alc.f),-f rtl/alc.f,\
               rtl/alc_pkg.sv $(filter-out rtl/alc_pkg.sv,$(wildcard rtl/*.sv)))
TB_SV       := dv/model/alc_dpi_pkg.sv dv/tb/tb_clk_if.sv dv/tb/tb_axil_if.sv \
               dv/tb/tb_axi_if.sv dv/tb/tb_stream_pkg.sv dv/tb/tb_pkg.sv dv/tb/tb_core_mon.sv \
               dv/tb/tb_slice_mon.sv dv/tb/tb_read_hold_mon.sv dv/tb/tb_shared_mon.sv dv/tb/tb_top.sv \
               dv/coverage/alc_cov.sv
TB_C        := dv/model/alc_model.c dv/model/alc_decode.c dv/model/alc_dpi.c
TB_DEPS     := $(TB_SV) $(TB_C) $(wildcard dv/tb/*.svh dv/model/*.h rtl/*.sv rtl/*.svh rtl/*.f) \
               dv/tb/test.mk

# Lint belongs to the lint target, so warnings do not stop a test build. Low
# C++ optimization halves the build time, and the runs stay short.
TB_VFLAGS   := --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
               --x-assign unique --x-initial unique -Irtl -Idv/tb -Idv/model \
               --top-module tb_top -CFLAGS "-I$(CURDIR)/dv/model" \
               -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

# The test builds carry the coverage counters, so make coverage merges the
# data of these runs instead of building and running them again. The 16-core
# build counts the cover groups only, because its line points repeat those
# of the 2 and 4-core builds.
TB_COV_line := --coverage-line --coverage-user
TB_COV_user := --coverage-user

# The 2 and 4-core builds compile every generated file on its own instead of
# in a few large groups. That costs about 350 CPU-seconds more in make test,
# but a mutant copy changes only a few of the files and takes the rest from
# ccache.
TB_GROUPS_c2 := --output-groups 0
TB_GROUPS_c4 := --output-groups 0

# build name, cores, couples, coverage
TB_BUILDS   := c2:2:1024:line c4:4:512:line c16:16:2048:user

define TB_BUILD_RULE
$(TB_DIR)/$(word 1,$(subst :, ,$(1)))/Vtb_top: $(TB_DEPS)
	@mkdir -p $$(@D)
	$(VERILATOR) $(TB_VFLAGS) $(TB_COV_$(word 4,$(subst :, ,$(1)))) \
	  $(TB_GROUPS_$(word 1,$(subst :, ,$(1)))) \
	  -GNUM_CORES=$(word 2,$(subst :, ,$(1))) -GMAX_COUPLES=$(word 3,$(subst :, ,$(1))) \
	  $(TB_RTL) $(TB_SV) $(TB_C) \
	  --Mdir $$(@D) -o Vtb_top > $$(@D)/build.log 2>&1 || { tail -n 40 $$(@D)/build.log; exit 1; }
endef
$(foreach b,$(TB_BUILDS),$(eval $(call TB_BUILD_RULE,$(b))))

# Random stream check
RNG_DIR     := $(TB_DIR)/rng
RNG_LOG     := $(RNG_DIR)/rng_check.log

$(RNG_DIR)/rng_check: dv/tb/rng_check.sv dv/tb/test.mk
	@mkdir -p $(@D)
	$(VERILATOR) --binary --timing -j 2 -Wno-fatal -Wno-lint -Wno-style dv/tb/rng_check.sv \
	  --Mdir $(@D) -o rng_check > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

# Runs the tests of one target from the list, TB_JOBS at once, and prints
# their verdicts in list order. Any failure fails the target, except a test
# listed as top/NAME in the known failures. With TB_STOP=1 no test is
# started after the first failure, which the mutant runs use. A testbench is
# made when the first of its tests is reached, so a run that stops early
# does not build the testbenches of tests it never starts.
TB_JOBS     ?= $(or $(TEST_JOBS),1)
TB_STOP     ?= 0

define TB_RUN
	@runs=""; made=""; running=0; fail=0; \
	while read -r name build seed cycles target; do \
	  case "$$name" in ''|\#*) continue;; esac; \
	  [ "$$target" = "$(1)" ] || continue; \
	  case " $$made " in *" $$build "*) ;; *) \
	    $(MAKE) --no-print-directory -s $(TB_DIR)/$$build/Vtb_top || { fail=1; break; }; \
	    made="$$made $$build" ;; esac; \
	  runs="$$runs $$build/$$name"; \
	  ( log=$(TB_DIR)/$$build/$$name.log; rm -f $(TB_DIR)/$$build/$$name.dat; \
	    $(TB_DIR)/$$build/Vtb_top +TEST=$$name +MAX_CYCLES=$$cycles +verilator+seed+$$seed \
	      +verilator+rand+reset+2 +verilator+coverage+file+$(TB_DIR)/$$build/$$name.dat \
	      $(TB_PLUSARGS) < /dev/null > $$log 2>&1; rc=$$?; \
	    grep -h "PERF" $$log; \
	    if [ $$rc -eq 0 ] && grep -q "^PASS: $$name" $$log; then echo "PASS: top $$name"; \
	      if grep -qx "top/$$name" dv/known_failures.txt; then \
	        echo "note: top $$name passes but is listed in dv/known_failures.txt"; fi; \
	    elif grep -qx "top/$$name" dv/known_failures.txt; then \
	      echo "known failure: top $$name (see $$log)"; grep -m 8 "ERROR\|FAIL\|Error" $$log; \
	    else echo "FAIL: top $$name (see $$log)"; grep -m 8 "ERROR\|FAIL\|Error" $$log; exit 1; fi; \
	    exit 0 ) > $(TB_DIR)/$$build/$$name.verdict & \
	  running=$$((running + 1)); \
	  if [ $$running -ge $(TB_JOBS) ]; then wait -n || fail=1; running=$$((running - 1)); fi; \
	  [ $$fail -eq 1 ] && [ "$(TB_STOP)" = 1 ] && break; \
	done < $(TB_LIST); \
	while [ $$running -gt 0 ]; do wait -n || fail=1; running=$$((running - 1)); done; \
	for run in $$runs; do cat $(TB_DIR)/$$run.verdict; done; \
	exit $$fail
endef

.PHONY: test-top test-top-full perf-top

# Extra plusargs for every run of a target, for example +READ_HOLD for the
# read hold summary of tb_read_hold_mon
TB_PLUSARGS ?=

# The 2 and 4-core testbenches are built side by side, one build for every
# 4 GB of available memory. With TB_STOP=1 neither is built ahead, and a
# mutant row killed by a 2-core test never builds the 4-core testbench.
TB_TOP_BUILDS := $(TB_DIR)/c2/Vtb_top $(TB_DIR)/c4/Vtb_top
TB_BUILD_JOBS ?= $(shell awk '/^MemAvailable:/ { n = int($$2 / 4194304); print (n < 1 ? 1 : n) }' \
                   /proc/meminfo)

# The stream check is reported first but fails the target only at the end,
# so that every test still runs.
test-top: $(RNG_DIR)/rng_check
	@$(if $(filter 1,$(TB_STOP)),:,$(MAKE) --no-print-directory -Otarget -j$(TB_BUILD_JOBS) \
	  $(TB_TOP_BUILDS))
	@$(RNG_DIR)/rng_check +verilator+seed+1 > $(RNG_LOG) 2>&1; \
	  if grep -q "^PASS: rng_check" $(RNG_LOG); then echo "PASS: top rng_check"; \
	  else echo "FAIL: top rng_check (see $(RNG_LOG))"; grep -m 8 "ERROR\|FAIL\|Error" $(RNG_LOG); fi
	$(call TB_RUN,top)
	@grep -q "^PASS: rng_check" $(RNG_LOG)

test-top-full: $(TB_DIR)/c16/Vtb_top
	$(call TB_RUN,full)

perf-top: $(TB_DIR)/c16/Vtb_top
	$(call TB_RUN,perf)

perf: perf-top
