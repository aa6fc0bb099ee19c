# ============================================================================
# config.mk : ASAP7 synthesis of the 16-core 2,048-couple top
# ============================================================================

include $(dir $(lastword $(MAKEFILE_LIST)))../asap7.mk

export DESIGN_NAME     = alc_top
export DESIGN_NICKNAME = alc_full

export VERILOG_FILES      := $(call alc_sources,alc_full.f) $(ALC_MACRO_WRAPPERS)
export VERILOG_TOP_PARAMS  = NUM_CORES 16 MAX_COUPLES 2048
export SDC_FILE            = $(ALC_HOME)/syn/top/constraint.sdc
export ALC_COMMON_SDC      = $(ALC_HOME)/syn/constraint.sdc

# The sixteen slices are equal, so alc_slice is synthesized once from
# alc_slice/config.mk and read here as a black box.
export SYNTH_BLACKBOXES = alc_slice
