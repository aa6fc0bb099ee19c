# ============================================================================
# asap7.mk : ASAP7 flow settings shared by every build
# ============================================================================

ALC_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------

# Expands a file list of rtl/ and the lists it includes by -F. Options and
# the macro simulation models under dv/ are dropped because the flow reads
# the liberty views of the macros instead.
alc_sources = $(addprefix $(ALC_HOME)/rtl/,$(shell cd $(ALC_HOME)/rtl && \
  for list in $$(sed -n 's/^-F //p' $(1)) $(1); do \
    grep -v '^[-+]' $$list; \
  done | grep -v '^\.\./dv/'))

ALC_MACRO_WRAPPERS = $(ALC_HOME)/rtl/alc_ram_1rw_macro.sv \
                     $(ALC_HOME)/rtl/alc_ram_1r1w_macro.sv

export VERILOG_INCLUDE_DIRS = $(ALC_HOME)/rtl
export VERILOG_DEFINES      = -D ALC_ASAP7_MACROS
export SDC_FILE             = $(ALC_HOME)/syn/constraint.sdc

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

export SYNTH_HDL_FRONTEND      = slang
export SYNTH_ARGS              = -noabc
export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE = 0
export ADDER_MAP_FILE          =

# ----------------------------------------------------------------------------
# Macros and corners
# ----------------------------------------------------------------------------

ALC_MACROS = fakeram7_2048x39 \
             fakeram7_256x32 \
             fakeram7_128x64 \
             fakeram_512x8 \
             fakeregfile_32x46 \
             fakeregfile_64x64 \
             fakeregfile_128x64

ALC_MACRO_LEFS = $(foreach macro,$(ALC_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
ALC_MACRO_LIBS = $(foreach macro,$(ALC_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)

export ADDITIONAL_LEFS = $(ALC_MACRO_LEFS)
export ADDITIONAL_LIBS = $(ALC_MACRO_LIBS)

export CORNER          = WC
export CORNERS         = WC BC
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------

export POST_FINAL_REPORT_TCL = $(ALC_HOME)/syn/signoff.tcl

# ----------------------------------------------------------------------------
# Floorplan and placement defaults
# ----------------------------------------------------------------------------

export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export MACRO_PLACE_HALO  = 2 2
export PLACE_DENSITY     = 0.60
export TNS_END_PERCENT   = 100
