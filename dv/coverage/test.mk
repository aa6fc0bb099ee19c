# ============================================================================
# test.mk : merged line, branch and cover point coverage
# ============================================================================

.PHONY: coverage

COV_DIR     := $(or $(BUILD),build)/coverage
COV_VFLAGS  := --coverage-line --coverage-user
COV_SV      := dv/coverage/alc_cov.sv
COV_TB_DIR  := $(or $(BUILD),build)/tb

# Unit builds of the sources of the dv/ctrl, dv/dma, dv/core and dv/slice
# test builds, with the coverage counters on
$(COV_DIR)/ctrl/Vtb_ctrl: $(wildcard rtl/*.sv rtl/*.svh dv/ctrl/*) dv/tb/tb_axil_if.sv $(COV_SV)
	@mkdir -p $(@D)
	$(VERILATOR) --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style $(COV_VFLAGS) \
	  -CFLAGS -O1 --top-module tb_ctrl -Irtl -Idv/ctrl --Mdir $(@D) -o Vtb_ctrl \
	  $(CTRL_RTL) $(CTRL_TB) $(COV_SV) \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

$(COV_DIR)/dma/Vtb_dma: $(wildcard rtl/*.sv rtl/*.svh dv/dma/*) $(COV_SV)
	@mkdir -p $(@D)
	$(VERILATOR) --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style $(COV_VFLAGS) \
	  -CFLAGS -O1 --top-module tb_dma -GNUM_CLIENTS=17 -Irtl --Mdir $(@D) -o Vtb_dma \
	  $(DMA_SRCS) $(COV_SV) \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

$(COV_DIR)/core/tb_core: $(wildcard rtl/*.sv rtl/*.svh dv/core/* dv/model/*) $(COV_SV)
	@mkdir -p $(@D)
	$(VERILATOR) --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style $(COV_VFLAGS) \
	  -Irtl --top-module tb_core -GMAX_COUPLES=512 -CFLAGS "-O1 -I$(CURDIR)/dv/model" \
	  --Mdir $(@D) -o tb_core $(CORE_RTL) $(CORE_TB) $(COV_SV) \
	  dv/model/alc_model.c dv/model/alc_decode.c dv/model/alc_dpi.c \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

$(COV_DIR)/derm/tb_derm $(COV_DIR)/encout/tb_encout: $(wildcard rtl/*.sv rtl/*.svh dv/slice/* dv/model/*) $(COV_SV)
	@mkdir -p $(@D)
	$(VERILATOR) --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style $(COV_VFLAGS) \
	  -Irtl --top-module $(@F) -CFLAGS "-O1 -I$(CURDIR)/dv/model" --Mdir $(@D) -o $(@F) \
	  $(SLICE_$(patsubst tb_%,%,$(@F))) $(SLICE_C) $(COV_SV) \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

# Every run writes its own data file. The top-level runs of make test are
# reused when their data is newer than their build, and run here otherwise.
# A failing run fails the target, but the report is still printed so the
# figures stay visible.
coverage: $(COV_TB_DIR)/c2/Vtb_top $(COV_TB_DIR)/c4/Vtb_top $(COV_TB_DIR)/c16/Vtb_top \
  $(COV_DIR)/ctrl/Vtb_ctrl $(COV_DIR)/dma/Vtb_dma $(COV_DIR)/core/tb_core \
  $(COV_DIR)/derm/tb_derm $(COV_DIR)/encout/tb_encout
	@rm -rf $(COV_DIR)/dat $(COV_DIR)/logs; mkdir -p $(COV_DIR)/dat $(COV_DIR)/logs; \
	fail=0; \
	while read -r name build seed cycles target; do \
	  case "$$name" in ''|\#*) continue;; esac; \
	  bin=$(COV_TB_DIR)/$$build/Vtb_top; dat=$(COV_TB_DIR)/$$build/$$name.dat; \
	  log=$(COV_TB_DIR)/$$build/$$name.log; \
	  if [ "$$dat" -nt "$$bin" ] && grep -q "^PASS: $$name" $$log; then \
	    echo "PASS: coverage run top $$name (from make test)"; \
	  elif $$bin +TEST=$$name +MAX_CYCLES=$$cycles +verilator+seed+$$seed \
	       +verilator+rand+reset+2 +verilator+coverage+file+$$dat \
	       > $$log 2>&1 && grep -q "^PASS: $$name" $$log; then echo "PASS: coverage run top $$name"; \
	  elif grep -qx "top/$$name" dv/known_failures.txt; then \
	    echo "known failure: coverage run top $$name (see $$log)"; \
	  else echo "FAIL: coverage run top $$name (see $$log)"; fail=1; fi; \
	  cp $$log $(COV_DIR)/logs/top_$$name.log; \
	  [ ! -e $$dat ] || cp $$dat $(COV_DIR)/dat/top_$$name.dat; \
	done < dv/tb/tests.list; \
	for t in regs ring0 reject addrend profswap cfull cwerr descerr abort abortdone prio midreset stale; do \
	  log=$(COV_DIR)/logs/ctrl_$$t.log; \
	  if timeout 300 $(COV_DIR)/ctrl/Vtb_ctrl +TEST=$$t +verilator+seed+7 \
	       +verilator+coverage+file+$(COV_DIR)/dat/ctrl_$$t.dat > $$log 2>&1 \
	     && grep -q "^PASS" $$log; then echo "PASS: coverage run ctrl $$t"; \
	  else echo "FAIL: coverage run ctrl $$t (see $$log)"; fail=1; fi; \
	done; \
	for args in "+TEST=random +SEED=1" "+TEST=random +SEED=2" "+TEST=throughput" "+TEST=stall" \
	            "+TEST=late_write"; do \
	  tag=$$(echo $$args | sed 's/+TEST=//; s/ +SEED=/_/'); log=$(COV_DIR)/logs/dma_$$tag.log; \
	  if timeout 300 $(COV_DIR)/dma/Vtb_dma $$args \
	       +verilator+coverage+file+$(COV_DIR)/dat/dma_$$tag.dat > $$log 2>&1 \
	     && grep -q "^PASS" $$log; then echo "PASS: coverage run dma $$tag"; \
	  else echo "FAIL: coverage run dma $$tag (see $$log)"; fail=1; fi; \
	done; \
	for args in "+test=small +seed=1" "+test=reset +seed=4" "+test=crc +seed=5" "+test=abort +seed=6"; do \
	  tag=$$(echo $$args | sed 's/+test=//; s/ +seed=/_/'); log=$(COV_DIR)/logs/core_$$tag.log; \
	  if timeout 300 $(COV_DIR)/core/tb_core $$args \
	       +verilator+coverage+file+$(COV_DIR)/dat/core_$$tag.dat > $$log 2>&1 \
	     && grep -q "^PASS" $$log; then echo "PASS: coverage run core $$tag"; \
	  else echo "FAIL: coverage run core $$tag (see $$log)"; fail=1; fi; \
	done; \
	for tb in derm encout; do \
	  log=$(COV_DIR)/logs/slice_$$tb.log; \
	  if timeout 300 $(COV_DIR)/$$tb/tb_$$tb +verilator+coverage+file+$(COV_DIR)/dat/slice_$$tb.dat \
	       > $$log 2>&1 && grep -q "^PASS" $$log; then echo "PASS: coverage run slice $$tb"; \
	  else echo "FAIL: coverage run slice $$tb (see $$log)"; fail=1; fi; \
	done; \
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DIR)/dat/*.dat; \
	rm -rf $(COV_DIR)/annotated; \
	verilator_coverage --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_DIR)/merged.dat \
	  > $(COV_DIR)/annotate.log; \
	python3 dv/coverage/report.py --data $(COV_DIR)/merged.dat --logs $(COV_DIR)/logs \
	  --exclude dv/coverage/exclude.tsv --points dv/coverage/points.tsv --min 90 || fail=1; \
	[ $$fail -eq 0 ] && echo "PASS: coverage" || { echo "FAIL: coverage"; exit 1; }
