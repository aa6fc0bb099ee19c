# ============================================================================
# config.mk : ASAP7 synthesis of alc_slice at 2,048 couples
# ============================================================================

include $(dir $(lastword $(MAKEFILE_LIST)))../../asap7.mk

export DESIGN_NAME     = alc_slice
export DESIGN_NICKNAME = alc_full_slice

export VERILOG_FILES      := $(call alc_sources,alc_full.f) $(ALC_MACRO_WRAPPERS)
export VERILOG_TOP_PARAMS  = MAX_COUPLES 2048
