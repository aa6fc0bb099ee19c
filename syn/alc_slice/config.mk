# ============================================================================
# config.mk : ASAP7 block build of alc_slice, 512 couples
# ============================================================================

include $(dir $(lastword $(MAKEFILE_LIST)))../asap7.mk

export DESIGN_NAME = alc_slice

# Hardened under a top, the block results must sit where the top looks for
# them, so the top build gives the nickname on the command line.
export DESIGN_NICKNAME = $(or $(ALC_BLOCK_NICKNAME),alc_slice)

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------

export VERILOG_FILES      := $(call alc_sources,alc_layout.f)
export VERILOG_TOP_PARAMS  = MAX_COUPLES 512

# ----------------------------------------------------------------------------
# Block floorplan and power
# ----------------------------------------------------------------------------

# M6 and above belong to the top, which drops its straps onto the block
# pins on M5.
export MAX_ROUTING_LAYER = M5
export PDN_TCL           = $(ALC_HOME)/syn/alc_slice/pdn.tcl
