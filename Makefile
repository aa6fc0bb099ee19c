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

lint:
	@set -e; for b in $(BUILDS); do \
	  echo "lint: verilator $$b"; \
	  $(VERILATOR) --lint-only -Wall --top-module alc_top rtl/alc_lint.vlt -F rtl/alc_$$b.f; \
	  echo "lint: slang $$b"; \
	  $(SLANG) -q --top alc_top -F rtl/alc_$$b.f; \
	done
	@echo "lint: passed"

# ----------------------------------------------------------------------------
# Elaboration: no latch, loop, undriven or multiply driven net
# ----------------------------------------------------------------------------

elab:
	@mkdir -p $(BUILD)/elab
	@set -e; for b in $(BUILDS); do \
	  echo "elab: yosys $$b"; \
	  BUILD_FILE=rtl/alc_$$b.f $(YOSYS) -q -l $(BUILD)/elab/$$b.log -c syn/elab.tcl \
	    >/dev/null 2>&1 || { tail -n 30 $(BUILD)/elab/$$b.log; exit 1; }; \
	done
	@echo "elab: passed"

# ----------------------------------------------------------------------------
# Tests: every area's self-checking tests, known failures listed apart
# ----------------------------------------------------------------------------

-include $(wildcard dv/*/test.mk)
-include dv/py/accuracy.mk

test:
	@pass=0; fail=0; known=0; failed=""; \
	for t in $(TESTS); do \
	  echo "=== $$t"; start=$$(date +%s); \
	  if $(MAKE) --no-print-directory $$t; then \
	    pass=$$((pass + 1)); \
	    if grep -qx "$$t" $(KNOWN_FAIL) 2>/dev/null; then \
	      echo "note: $$t passes but is listed in $(KNOWN_FAIL)"; fi; \
	  elif grep -qx "$$t" $(KNOWN_FAIL) 2>/dev/null; then \
	    known=$$((known + 1)); echo "known failure: $$t"; \
	  else \
	    fail=$$((fail + 1)); failed="$$failed $$t"; \
	  fi; \
	  echo "time: $$t $$(( $$(date +%s) - start )) s"; \
	done; \
	echo "known failures: $$known"; \
	[ -z "$$failed" ] || echo "failed:$$failed"; \
	echo "test: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# ----------------------------------------------------------------------------
# Outside CI: synthesis, layout, accuracy probe, performance
# ----------------------------------------------------------------------------

-include syn/syn.mk

clean:
	rm -rf $(BUILD)
