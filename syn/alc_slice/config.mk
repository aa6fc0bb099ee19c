# ============================================================================
# config.mk : ASAP7 block build of alc_slice, 512 couples
# ============================================================================

ALC_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM         = asap7
export DESIGN_NAME      = alc_slice
export DESIGN_NICKNAME  = alc_slice

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------

ALC_LAYOUT_LIST := $(shell cd $(ALC_HOME)/rtl && \
  for list in $$(sed -n 's/^-F //p' alc_layout.f) alc_layout.f; do \
    grep -v '^[-+]' $$list; \
  done | grep -v '^\.\./dv/')

export VERILOG_FILES        := $(addprefix $(ALC_HOME)/rtl/,$(ALC_LAYOUT_LIST))
export VERILOG_INCLUDE_DIRS := $(ALC_HOME)/rtl
export VERILOG_DEFINES      = -D ALC_ASAP7_MACROS
export VERILOG_TOP_PARAMS   = MAX_COUPLES 512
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
# Corners and macros
# ----------------------------------------------------------------------------

ALC_MACROS = fakeram7_256x32 \
             fakeram7_128x64 \
             fakeram_512x8 \
             fakeregfile_32x46 \
             fakeregfile_64x64 \
             fakeregfile_128x64

export ADDITIONAL_LEFS = $(foreach macro,$(ALC_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(ALC_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)

export CORNER          = WC
export CORNERS         = WC BC
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------

export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export MACRO_PLACE_HALO  = 2 2
export PLACE_DENSITY     = 0.60
export TNS_END_PERCENT   = 100
