# ============================================================================
# Makefile : lint, test, elab, synth and layout entry points
# ============================================================================

SHELL        := /bin/bash
BUILD        ?= build
BUILDS       := full layout small
TESTS        := test-model test-ram test-siso test-core test-dma test-ctrl test-slice test-top \
                test-top-full perf-top
KNOWN_FAIL   := dv/known_failures.txt
VERILATOR    ?= verilator
SLANG        ?= slang
YOSYS        ?= yosys
export TMPDIR := /tmp

.PHONY: all lint test elab synth pnr pnr-synth clean

all: lint test elab

# ----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on every shipped build
# ----------------------------------------------------------------------------

LINT_VERILATOR := $(addprefix lint-verilator-,$(BUILDS))
LINT_SLANG     := $(addprefix lint-slang-,$(BUILDS))
ELAB_RUNS      := $(addprefix elab-,$(BUILDS))

.PHONY: $(LINT_VERILATOR) $(LINT_SLANG) $(ELAB_RUNS)

lint: lint-format $(LINT_VERILATOR) $(LINT_SLANG)
	@echo "lint: passed"

# alc_pkg.sv keeps its constant tables aligned by hand, which the formatter
# would undo, so it is left out.
FORMAT       ?= verible-verilog-format
FORMAT_FLAGS := --wrap_spaces=2
FORMAT_FILES := $(filter-out rtl/alc_pkg.sv,$(wildcard rtl/*.sv))

.PHONY: format lint-format

format:
	@$(FORMAT) $(FORMAT_FLAGS) --inplace $(FORMAT_FILES)

lint-format:
	@echo "lint: verible format"
	@$(FORMAT) $(FORMAT_FLAGS) --verify --inplace $(FORMAT_FILES) 2>&1 | head -n 20; \
	  test $${PIPESTATUS[0]} -eq 0 || { echo "lint: run make format"; exit 1; }

$(LINT_VERILATOR): lint-verilator-%:
	@echo "lint: verilator $*"
	@$(VERILATOR) --lint-only -Wall --top-module alc_top rtl/alc_lint.vlt -F rtl/alc_$*.f

$(LINT_SLANG): lint-slang-%:
	@echo "lint: slang $*"
	@$(SLANG) -q --top alc_top -F rtl/alc_$*.f

# ----------------------------------------------------------------------------
# Elaboration: no latch, loop, undriven or multiply driven net
# ----------------------------------------------------------------------------

elab: $(ELAB_RUNS)
	@echo "elab: passed"

$(ELAB_RUNS): elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "elab: yosys $*"
	@BUILD_FILE=rtl/alc_$*.f $(YOSYS) -q -l $(BUILD)/elab/$*.log -c syn/elab.tcl \
	  >/dev/null 2>&1 || { tail -n 30 $(BUILD)/elab/$*.log; exit 1; }

# ----------------------------------------------------------------------------
# Tests: every area's self-checking tests, known failures listed apart
# ----------------------------------------------------------------------------

include dv/seed_cases.mk
-include $(wildcard dv/*/test.mk)
-include dv/py/accuracy.mk

# Slots of targets, longest first, each slot run in order. test-top-full and
# perf-top share one slot because both make the same 16-core build. A target
# of TESTS left out of the slots gets one of its own. Every target writes its
# own log, and the logs are printed in the order of TESTS.
TEST_JOBS  ?= 1
TEST_SLOTS := test-top-full:perf-top test-top test-ctrl test-slice test-dma test-core \
              test-siso test-ram test-model
TEST_LOGS  := $(BUILD)/test

test:
	@rm -rf $(TEST_LOGS); mkdir -p $(TEST_LOGS); \
	running=0; \
	for slot in $(TEST_SLOTS) $(filter-out $(subst :, ,$(TEST_SLOTS)),$(TESTS)); do \
	  ( for t in $$(echo $$slot | tr ':' ' '); do \
	      case " $(TESTS) " in *" $$t "*) ;; *) continue;; esac; \
	      start=$$(date +%s); \
	      $(MAKE) --no-print-directory $$t > $(TEST_LOGS)/$$t.log 2>&1; \
	      echo $$? > $(TEST_LOGS)/$$t.rc; \
	      echo $$(( $$(date +%s) - start )) > $(TEST_LOGS)/$$t.time; \
	    done ) & \
	  running=$$((running + 1)); \
	  if [ $$running -ge $(TEST_JOBS) ]; then wait -n; running=$$((running - 1)); fi; \
	done; \
	wait; \
	pass=0; fail=0; known=0; failed=""; \
	for t in $(TESTS); do \
	  echo "=== $$t"; \
	  cat $(TEST_LOGS)/$$t.log 2>/dev/null; \
	  if [ "$$(cat $(TEST_LOGS)/$$t.rc 2>/dev/null)" = 0 ]; then \
	    pass=$$((pass + 1)); \
	    if grep -qx "$$t" $(KNOWN_FAIL) 2>/dev/null; then \
	      echo "note: $$t passes but is listed in $(KNOWN_FAIL)"; fi; \
	  elif grep -qx "$$t" $(KNOWN_FAIL) 2>/dev/null; then \
	    known=$$((known + 1)); echo "known failure: $$t"; \
	  else \
	    fail=$$((fail + 1)); failed="$$failed $$t"; \
	  fi; \
	  echo "time: $$t $$(cat $(TEST_LOGS)/$$t.time 2>/dev/null || echo '?') s"; \
	done; \
	echo "known failures: $$known"; \
	[ -z "$$failed" ] || echo "failed:$$failed"; \
	echo "test: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# ----------------------------------------------------------------------------
# Outside CI: synthesis, layout, accuracy probe, performance
# ----------------------------------------------------------------------------

-include syn/syn.mk

# ----------------------------------------------------------------------------
# Seed sweep of the randomized tests, outside CI
# ----------------------------------------------------------------------------

# The unit testbenches are built by their build targets alone, so the fixed
# runs of their test targets are not repeated. Every unit binary is removed
# first, so that a failed build leaves runs that do not start instead of an
# old binary.
REGRESS_JOBS    ?= $(shell nproc)
REGRESS_SEEDS   ?= 100
REGRESS_FIRST   ?= 1001
REGRESS_TIMEOUT ?= 900
REGRESS_UNITS   := build-siso build-core build-dma build-ctrl build-slice
REGRESS_BINS    := $(addprefix $(BUILD)/,siso/obj/tb_siso core/perm/tb_perm \
                   core/c512/tb_core core/c2048/tb_core dma/n5/tb_dma dma/n17/tb_dma \
                   ctrl/Vtb_ctrl slice/derm/tb_derm slice/encout/tb_encout)

.PHONY: regress
regress: $(TB_DIR)/c4/Vtb_top
	@rm -rf $(BUILD)/regress $(REGRESS_BINS); mkdir -p $(BUILD)/regress
	@for t in $(REGRESS_UNITS); do \
	  $(MAKE) --no-print-directory $$t > $(BUILD)/regress/$$t.log 2>&1 || \
	    echo "regress: $$t failed, see $(BUILD)/regress/$$t.log"; \
	done
	@dv/regress.sh $(BUILD) $(REGRESS_JOBS) $(REGRESS_FIRST) $(REGRESS_SEEDS) $(REGRESS_TIMEOUT)

clean:
	rm -rf $(BUILD)
