# ============================================================================
# config.mk : ASAP7 block build of alc_siso
# ============================================================================

include $(dir $(lastword $(MAKEFILE_LIST)))../../asap7.mk

export DESIGN_NAME = alc_siso

# The slice build looks for the block under its own nickname followed by
# the block name, and that nickname reaches this file only from the command
# line of the top build.
export DESIGN_NICKNAME = $(or $(ALC_BLOCK_NICKNAME),alc_slice)_alc_siso

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------

export VERILOG_FILES := $(call alc_sources,alc_layout.f)

# ----------------------------------------------------------------------------
# Block floorplan and power
# ----------------------------------------------------------------------------

# M6 and above belong to the slice, which drops its straps onto the block
# pins on M5. Four routing layers need a lower utilization than the default.
export MAX_ROUTING_LAYER = M5
export CORE_UTILIZATION  = 35
export PDN_TCL           = $(ALC_HOME)/syn/alc_slice/alc_siso/pdn.tcl

# Clock tree latency of the block (ps) for its port delays in
# constraint.sdc: the latest (WC) and earliest (BC) latency its registers
# see. The first layout run of the block built a tree of about 390 ps at
# WC. The BC figure is an estimate, set below any BC latency expected.
export ALC_PORT_LATENCY_IN  = 380
export ALC_PORT_LATENCY_OUT = 150
