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
# Hardened alc_siso
# ----------------------------------------------------------------------------

# alc_siso is laid out from alc_siso/config.mk and placed once as a macro,
# but only in the layout, where the top gives the nickname. The slice alone
# (pnr-synth-slice, timing-slice) stays flat so that its cells are counted
# whole. BLOCKS is not exported, because the block build would then harden
# itself again.
ifneq ($(ALC_BLOCK_NICKNAME),)
BLOCKS = alc_siso
endif

ifneq ($(BLOCKS),)
FLOW_VARIANT ?= base
WORK_HOME    ?= .

ALC_SISO_DIR = $(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)_alc_siso/$(FLOW_VARIANT)

# Each corner reads its own timing model of the block, as in the top.
override export ADDITIONAL_LIBS = $(ALC_MACRO_LIBS) $(ALC_SISO_DIR)/alc_siso_WC.lib
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ALC_MACRO_LIBS) $(ALC_SISO_DIR)/alc_siso_BC.lib

$(ALC_SISO_DIR)/alc_siso_WC.lib $(ALC_SISO_DIR)/alc_siso_BC.lib: $(ALC_SISO_DIR)/alc_siso.lef ;

# The block is read from its timing model alone. Given its RTL as well, the
# frontend black-boxes that module and hands the instance its local
# parameters and generate variables, which the model lacks, so synthesis
# stops at the hierarchy check.
ALC_SISO_ONLY = alc_siso.sv alc_siso_fwd.sv alc_siso_acq.sv alc_siso_bound.sv alc_acs.sv alc_ext.sv
override export VERILOG_FILES := $(filter-out $(addprefix $(ALC_HOME)/rtl/,$(ALC_SISO_ONLY)),$(VERILOG_FILES))
endif

# ----------------------------------------------------------------------------
# Block floorplan and power
# ----------------------------------------------------------------------------

# M7 and above belong to the top, which drops its straps onto the block
# pins on M6. M5 and below are taken over alc_siso by the block itself.
export MAX_ROUTING_LAYER = M6
export PDN_TCL           = $(ALC_HOME)/syn/alc_slice/pdn.tcl
export MACRO_ROWS_HALO_X = 2
export MACRO_ROWS_HALO_Y = 2

# Clock tree latency of the level (ps) for its port delays in
# constraint.sdc: the latest (WC) and earliest (BC) latency its registers
# see. The first tree of this level reached the flops inside alc_siso at up
# to 833 ps at WC and its earliest sinks, the RAM macros, at 452 ps at BC.
# The 400 ps used before that tree was built left 3,497 inputs failing hold
# by up to 410 ps, more than hold repair may buffer. Only the layout sets
# them; the synthesis builds keep an ideal clock.
ifneq ($(ALC_BLOCK_NICKNAME),)
export ALC_PORT_LATENCY_IN  = 840
export ALC_PORT_LATENCY_OUT = 400
endif
