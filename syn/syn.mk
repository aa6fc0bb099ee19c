# ============================================================================
# syn.mk : synthesis, timing, layout and gate-level targets
# ============================================================================

SYN_BUILD      := $(abspath $(BUILD))
SYN_FLOW        = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile
SYN_PYTHON     ?= python3
OPENROAD       ?= openroad

SYN_LAYOUT_CFG := $(CURDIR)/syn/config.mk
SYN_SLICE_CFG  := $(CURDIR)/syn/alc_slice/config.mk
SYN_FULL_CFG   := $(CURDIR)/syn/full/config.mk
SYN_FULL_SLICE := $(CURDIR)/syn/full/alc_slice/config.mk

# Work folders of the flow, one per build
SYN_LAYOUT_DIR := $(SYN_BUILD)/pnr-synth
SYN_SLICE_DIR  := $(SYN_BUILD)/slice
SYN_FULL_DIR   := $(SYN_BUILD)/synth
SYN_PNR_DIR    := $(SYN_BUILD)/pnr

# Flow results of a work folder, a nickname and a file
syn_result = $(1)/results/asap7/$(2)/base/$(3)
syn_report = $(1)/reports/asap7/$(2)/base/$(3)

SYN_LAYOUT_NETLIST := $(call syn_result,$(SYN_LAYOUT_DIR),alc_layout,1_2_yosys.v)
SYN_SLICE_NETLIST  := $(call syn_result,$(SYN_SLICE_DIR),alc_slice,1_2_yosys.v)
SYN_FULL_NETLIST   := $(call syn_result,$(SYN_FULL_DIR)/top,alc_full,1_2_yosys.v)
SYN_FULL_SLICE_V   := $(call syn_result,$(SYN_FULL_DIR)/slice,alc_full_slice,1_2_yosys.v)

.PHONY: synth synth-report pnr pnr-check pnr-slice-floorplan pnr-synth pnr-synth-slice timing-layout timing-slice

# ----------------------------------------------------------------------------
# Flow runs
# ----------------------------------------------------------------------------

# Runs one flow target in a work folder and shows the log tail on failure.
# $(1) folder, $(2) config, $(3) target, $(4) extra variables
define syn_flow
	@mkdir -p $(1)
	@echo "flow: $(notdir $(2)) $(3) in $(1)"
	@cd $(1) && $(SYN_FLOW) DESIGN_CONFIG=$(2) $(4) $(3) > $(1)/$(notdir $(3)).log 2>&1 || \
	  { tail -n 40 $(1)/$(notdir $(3)).log; exit 1; }
endef

# Prints one variable of a config.
syn_var = $$($(SYN_FLOW) -s DESIGN_CONFIG=$(1) $(3) print-$(2) | sed 's/^[A-Z_]*: //')

# ----------------------------------------------------------------------------
# Timing of a netlist at the slow corner
# ----------------------------------------------------------------------------

# The netlist is timed as synthesized and again after repair_design has
# buffered and resized it, which is the netlist placement starts from.
# Setup is timed at WC, and hold at BC and WC.
# $(1) top, $(2) netlists, $(3) config for the libraries, $(4) report,
# $(5) extra variables of the config
SYN_TIMING_SECTIONS := "summary as synthesized" "summary after repair_design" \
                       "worst slack per path group after repair_design" \
                       "worst paths after repair_design" \
                       "worst hold paths at BC after repair_design" \
                       "worst hold paths at WC after repair_design" \
                       "worst slack per module after repair_design" \
                       "worst hold slack per module after repair_design"
SYN_TIMING_FIGURES  := worst_setup_slack_ps worst_hold_slack_bc_ps worst_hold_slack_wc_ps

define syn_timing
	@echo "timing: $(1), setup at WC and hold at BC and WC, as synthesized and after repair_design"
	@STA_TOP=$(1) STA_NETLISTS="$(2)" STA_SDC=$(CURDIR)/syn/constraint.sdc STA_REPORT=$(4) \
	  STA_LIBS="$(call syn_var,$(3),WC_LIB_FILES,$(5))" \
	  STA_BC_LIBS="$(call syn_var,$(3),BC_LIB_FILES,$(5))" \
	  STA_LEFS="$(call syn_var,$(3),TECH_LEF,$(5)) $(call syn_var,$(3),SC_LEF,$(5)) $(call syn_var,$(3),ADDITIONAL_LEFS,$(5))" \
	  STA_DONT_USE="$(call syn_var,$(3),DONT_USE_CELLS,$(5))" \
	  $(OPENROAD) -no_init -no_splash -exit syn/report_timing.tcl > $(basename $(4)).log 2>&1 || \
	  { tail -n 20 $(basename $(4)).log; exit 1; }
	@for section in $(SYN_TIMING_SECTIONS); do \
	  grep -q "^$$section$$" $(4) || { echo "timing: section '$$section' missing in $(4)"; exit 1; }; \
	done
	@for figure in $(SYN_TIMING_FIGURES); do \
	  test $$(grep -c "^$$figure  *-\?[0-9][0-9.]*$$" $(4)) -eq 2 || \
	    { echo "timing: $$figure missing in a summary of $(4)"; exit 1; }; \
	done
	@sed -n -e '/^summary/,/^$$/p' -e '/^worst slack per path group after/,/^$$/p' $(4)
endef

# ----------------------------------------------------------------------------
# Two-core layout build, flat, and the slice alone
# ----------------------------------------------------------------------------

# Each run starts from a clean synthesis, because the flow does not track
# changes of the config files.
pnr-synth:
	$(call syn_flow,$(SYN_LAYOUT_DIR),$(SYN_LAYOUT_CFG),clean_synth,BLOCKS=)
	$(call syn_flow,$(SYN_LAYOUT_DIR),$(SYN_LAYOUT_CFG),synth,BLOCKS=)
	@$(SYN_PYTHON) syn/cell_report.py --budget \
	  $(call syn_report,$(SYN_LAYOUT_DIR),alc_layout,synth_stat.txt) > $(SYN_LAYOUT_DIR)/cells.txt
	@cat $(SYN_LAYOUT_DIR)/cells.txt

pnr-synth-slice:
	$(call syn_flow,$(SYN_SLICE_DIR),$(SYN_SLICE_CFG),clean_synth)
	$(call syn_flow,$(SYN_SLICE_DIR),$(SYN_SLICE_CFG),synth)
	@$(SYN_PYTHON) syn/cell_report.py --budget \
	  $(call syn_report,$(SYN_SLICE_DIR),alc_slice,synth_stat.txt) > $(SYN_SLICE_DIR)/cells.txt
	@cat $(SYN_SLICE_DIR)/cells.txt

timing-layout:
	@test -f $(SYN_LAYOUT_NETLIST) || { echo "timing-layout: run make pnr-synth first"; exit 1; }
	$(call syn_timing,alc_top,$(SYN_LAYOUT_NETLIST),$(SYN_LAYOUT_CFG),$(SYN_LAYOUT_DIR)/timing.txt,BLOCKS=)

timing-slice:
	@test -f $(SYN_SLICE_NETLIST) || { echo "timing-slice: run make pnr-synth-slice first"; exit 1; }
	$(call syn_timing,alc_slice,$(SYN_SLICE_NETLIST),$(SYN_SLICE_CFG),$(SYN_SLICE_DIR)/timing.txt)

# ----------------------------------------------------------------------------
# Sixteen-core build, the slice synthesized once
# ----------------------------------------------------------------------------

# The top netlist holds alc_slice as a black box, so only the netlist step of
# the flow is run. OpenSTA links the slice netlist under it.
synth:
	$(call syn_flow,$(SYN_FULL_DIR)/slice,$(SYN_FULL_SLICE),clean_synth)
	$(call syn_flow,$(SYN_FULL_DIR)/slice,$(SYN_FULL_SLICE),results/asap7/alc_full_slice/base/1_2_yosys.v)
	$(call syn_flow,$(SYN_FULL_DIR)/top,$(SYN_FULL_CFG),clean_synth)
	$(call syn_flow,$(SYN_FULL_DIR)/top,$(SYN_FULL_CFG),results/asap7/alc_full/base/1_2_yosys.v)
	@$(MAKE) --no-print-directory synth-report

synth-report:
	@test -f $(SYN_FULL_SLICE_V) -a -f $(SYN_FULL_NETLIST) || \
	  { echo "synth-report: run make synth first"; exit 1; }
	@$(SYN_PYTHON) syn/cell_report.py \
	  --slice-stat $(call syn_report,$(SYN_FULL_DIR)/slice,alc_full_slice,synth_stat.txt) \
	  $(call syn_report,$(SYN_FULL_DIR)/top,alc_full,synth_stat.txt) > $(SYN_FULL_DIR)/cells.txt
	$(call syn_timing,alc_top,$(SYN_FULL_SLICE_V) $(SYN_FULL_NETLIST),$(SYN_FULL_CFG),$(SYN_FULL_DIR)/timing.txt)
	@{ sed -n '/^summary/,/^$$/p' $(SYN_FULL_DIR)/cells.txt; \
	   sed -n '/^summary/,/^$$/p' $(SYN_FULL_DIR)/timing.txt; } > $(SYN_FULL_DIR)/summary.txt
	@grep -q '^macros ' $(SYN_FULL_DIR)/summary.txt && \
	  test $$(grep -c '^worst_setup_slack_ps ' $(SYN_FULL_DIR)/summary.txt) -eq 2 || \
	  { echo "synth: a report section is missing"; exit 1; }
	@cat $(SYN_FULL_DIR)/cells.txt
	@sed -n '/^worst slack per module after/,$$p' $(SYN_FULL_DIR)/timing.txt

# ----------------------------------------------------------------------------
# Layout, alc_siso and alc_slice hardened first
# ----------------------------------------------------------------------------

SYN_SISO_CFG := $(CURDIR)/syn/alc_slice/alc_siso/config.mk

PNR_SLICE_NICKNAME := alc_layout_alc_slice
PNR_SISO_NICKNAME  := $(PNR_SLICE_NICKNAME)_alc_siso
PNR_CORES          ?= 3
PNR_VARS            = ALC_BLOCK_NICKNAME=$(PNR_SLICE_NICKNAME) NUM_CORES=$(PNR_CORES)

# Prefix of every synthesis run of the layout, for example a lock command
# when several flow syntheses must not overlap.
PNR_SYNTH_WRAP ?=

# Runs one flow target of the layout.
# $(1) level, $(2) config, $(3) target, $(4) prefix
define pnr_flow
	@mkdir -p $(SYN_PNR_DIR)
	@echo "flow: $(1) $(3) in $(SYN_PNR_DIR)"
	@cd $(SYN_PNR_DIR) && $(4) $(SYN_FLOW) DESIGN_CONFIG=$(2) $(PNR_VARS) $(3) \
	  > $(SYN_PNR_DIR)/$(1)_$(3).log 2>&1 || { tail -n 40 $(SYN_PNR_DIR)/$(1)_$(3).log; exit 1; }
endef

# Lays out a block through its abstract. The flow names the block timing
# model after the corner, but the parent build asks for a typical one, so a
# copy with the same time is left under that name to keep the parent from
# laying out the block again. The parent reads the corner models only.
# $(1) block, $(2) config, $(3) nickname
define pnr_block
	$(call pnr_flow,$(1),$(2),synth,$(PNR_SYNTH_WRAP))
	$(call pnr_flow,$(1),$(2),generate_abstract)
	@cp -p $(call syn_result,$(SYN_PNR_DIR),$(3),$(1)_WC.lib) \
	  $(call syn_result,$(SYN_PNR_DIR),$(3),$(1)_typ.lib)
endef

# Each level is synthesized on its own, with the level below as a macro,
# and a run that stopped resumes at the step where it stopped. The flow does
# not track the config files, so a changed config needs the level's folders
# under $(SYN_PNR_DIR) removed first.
pnr:
	$(call pnr_block,alc_siso,$(SYN_SISO_CFG),$(PNR_SISO_NICKNAME))
	$(call pnr_block,alc_slice,$(SYN_SLICE_CFG),$(PNR_SLICE_NICKNAME))
	$(call pnr_flow,alc_top,$(SYN_LAYOUT_CFG),synth,$(PNR_SYNTH_WRAP))
	$(call pnr_flow,alc_top,$(SYN_LAYOUT_CFG),finish)
	@$(MAKE) --no-print-directory pnr-check

pnr-check:
	$(SYN_PYTHON) syn/check_pnr.py $(SYN_PNR_DIR) $(PNR_SISO_NICKNAME) $(PNR_SLICE_NICKNAME) alc_layout

# The first level alone, since each level takes most of a working day.
.PHONY: pnr-siso
pnr-siso:
	$(call pnr_block,alc_siso,$(SYN_SISO_CFG),$(PNR_SISO_NICKNAME))
	$(SYN_PYTHON) syn/check_pnr.py $(SYN_PNR_DIR) $(PNR_SISO_NICKNAME)

# Floorplan of the slice block over a finished alc_siso, to try its size
# and macro placement.
pnr-slice-floorplan:
	$(call pnr_block,alc_siso,$(SYN_SISO_CFG),$(PNR_SISO_NICKNAME))
	$(call pnr_flow,alc_slice,$(SYN_SLICE_CFG),synth,$(PNR_SYNTH_WRAP))
	$(call pnr_flow,alc_slice,$(SYN_SLICE_CFG),floorplan)

# ----------------------------------------------------------------------------
# Gate-level runs of the flat two-core netlist
# ----------------------------------------------------------------------------

SYN_GL_DIR     := $(SYN_BUILD)/gl
SYN_GL_BUILD   := $(SYN_GL_DIR)/verilator
SYN_CELLS      := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
SYN_LIBERTY    := $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_TT_nldm_2*.lib*)
SYN_GL_MACROS  := dv/ram/alc_fakeram_model.sv dv/ram/alc_fakeregfile_model.sv

# The coverage monitors bind to RTL parameters and unit ports that the
# netlist no longer has, so the gate-level build leaves them out.
SYN_GL_TB_SV   := $(filter-out dv/coverage/alc_cov.sv,$(TB_SV))
SYN_GL_DEPS    := syn/gl/gl_cells.py syn/gl/gl_bind.py rtl/alc_pkg.sv $(SYN_GL_MACROS) $(TB_SV) \
                  $(TB_C) $(wildcard dv/tb/*.svh dv/model/*.h)
SYN_GL_TESTS   ?= $(shell awk '$$5 == "top" && ($$2 == "c2" || $$2 == "c4") {print $$1}' $(TB_LIST))

.PHONY: gl-top gl-reset

# Verilator takes superlinear time over cell instances, so every standard
# cell is written in place from its Liberty function before the build. The
# C++ is compiled at -O0 to keep the build short, which makes the runs
# several times slower. The testbench sets the RTL parameters of alc_top,
# which the netlist no longer has, so a missing parameter is not an error.
$(SYN_GL_BUILD)/Vtb_top: $(SYN_LAYOUT_NETLIST) $(SYN_GL_DEPS)
	@mkdir -p $(@D)
	@start=$$(date +%s); \
	  $(SYN_PYTHON) syn/gl/gl_cells.py $(SYN_LAYOUT_NETLIST) $(@D)/gl_netlist.v $(SYN_LIBERTY) && \
	  $(SYN_PYTHON) syn/gl/gl_bind.py $(SYN_LAYOUT_NETLIST) $(@D)/gl_bind.sv && \
	  $(VERILATOR) $(TB_VFLAGS) -Wno-PINNOTFOUND -GNUM_CORES=2 -GMAX_COUPLES=512 \
	    -MAKEFLAGS "OPT_FAST=-O0 OPT_GLOBAL=-O0" \
	    rtl/alc_pkg.sv $(SYN_GL_MACROS) $(@D)/gl_netlist.v $(@D)/gl_bind.sv $(SYN_GL_TB_SV) $(TB_C) \
	    --Mdir $(@D) -o Vtb_top > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }; \
	  echo "gl-top: built in $$(( $$(date +%s) - start )) s"

$(SYN_LAYOUT_NETLIST):
	@echo "gl: run make pnr-synth first"; exit 1

# The smoke job is larger than this build and is only rejected, so a run
# that checks no extrinsic write fails.
gl-top: $(SYN_GL_BUILD)/Vtb_top
	@start=$$(date +%s); fail=0; tests=0; writes=0; \
	for name in $(SYN_GL_TESTS); do \
	  read -r seed cycles < <(awk -v name=$$name '$$1 == name {print $$3, $$4}' $(TB_LIST)); \
	  log=$(SYN_GL_BUILD)/$$name.log; \
	  $(SYN_GL_BUILD)/Vtb_top +TEST=$$name +MAX_CYCLES=$${cycles:-400000} \
	    +verilator+seed+$${seed:-1} +verilator+rand+reset+2 > $$log 2>&1; rc=$$?; \
	  checked=$$(sed -n 's/.* records, \([0-9]*\) extrinsic .*/\1/p' $$log | tail -n 1); \
	  tests=$$(( tests + 1 )); writes=$$(( writes + $${checked:-0} )); \
	  if [ $$rc -eq 0 ] && grep -q "^PASS: $$name" $$log; then \
	    echo "pass: gl-top $$name, $${checked:-0} extrinsic writes checked"; \
	  else \
	    grep -m 8 "ERROR\|FAIL\|Error" $$log; echo "FAIL: gl-top $$name (see $$log)"; fail=1; \
	  fi; \
	done; \
	echo "gl-top: ran in $$(( $$(date +%s) - start )) s"; \
	if [ $$writes -eq 0 ]; then echo "FAIL: gl-top checked no extrinsic write"; exit 1; fi; \
	[ $$fail -eq 0 ] || exit 1; \
	echo "PASS: gl-top, $$tests tests, $$writes extrinsic writes checked"

gl-reset:
	@test -f $(SYN_LAYOUT_NETLIST) || { echo "gl-reset: run make pnr-synth first"; exit 1; }
	@mkdir -p $(SYN_GL_DIR)/icarus
	iverilog -g2012 -s tb_gl_reset -o $(SYN_GL_DIR)/icarus/gl_reset.vvp \
	  $(wildcard $(SYN_CELLS)/*RVT*.v) $(SYN_CELLS)/empty.v $(SYN_GL_MACROS) \
	  $(SYN_LAYOUT_NETLIST) syn/gl/tb_gl_reset.sv > $(SYN_GL_DIR)/icarus/build.log 2>&1 || \
	  { tail -n 40 $(SYN_GL_DIR)/icarus/build.log; exit 1; }
	@vvp -n $(SYN_GL_DIR)/icarus/gl_reset.vvp > $(SYN_GL_DIR)/icarus/gl_reset.log 2>&1; \
	  grep "ERROR\|PASS\|FAIL" $(SYN_GL_DIR)/icarus/gl_reset.log | head -n 21; \
	  grep -q "^PASS: gl_reset" $(SYN_GL_DIR)/icarus/gl_reset.log
