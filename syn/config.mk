# ============================================================================
# config.mk : ASAP7 layout build, two cores and 512 couples
# ============================================================================

include $(dir $(lastword $(MAKEFILE_LIST)))asap7.mk

export DESIGN_NAME     = alc_top
export DESIGN_NICKNAME = alc_layout

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------

export VERILOG_FILES      := $(call alc_sources,alc_layout.f)
export VERILOG_TOP_PARAMS  = NUM_CORES 2 MAX_COUPLES 512

# ----------------------------------------------------------------------------
# Hardened slice
# ----------------------------------------------------------------------------

# alc_slice is laid out once from alc_slice/config.mk, with alc_siso inside
# it as a macro of its own, and placed twice as a macro. Giving BLOCKS empty
# on the command line builds the top flat. BLOCKS is not exported, because
# the block build would then harden itself again.
BLOCKS = alc_slice

ifneq ($(BLOCKS),)
FLOW_VARIANT ?= base
WORK_HOME    ?= .

# The flow clears inherited variables before each step, so the block
# nickname must come from the command line to reach every step of the block.
ALC_BLOCK_NICKNAME_REQUIRED = $(DESIGN_NICKNAME)_alc_slice
ifneq ($(ALC_BLOCK_NICKNAME),$(ALC_BLOCK_NICKNAME_REQUIRED))
$(error give ALC_BLOCK_NICKNAME=$(ALC_BLOCK_NICKNAME_REQUIRED) on the command line, or BLOCKS= for a flat build)
endif

ALC_BLOCK_DIR = $(WORK_HOME)/results/$(PLATFORM)/$(ALC_BLOCK_NICKNAME)/$(FLOW_VARIANT)

# The block abstract has one timing model per corner, while the flow expects
# a single typical one. The macro libraries are pinned here so that each
# corner reads its own model of the block, and the flow cannot append the
# typical one.
override export ADDITIONAL_LIBS = $(ALC_MACRO_LIBS) $(ALC_BLOCK_DIR)/alc_slice_WC.lib
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ALC_MACRO_LIBS) $(ALC_BLOCK_DIR)/alc_slice_BC.lib

$(ALC_BLOCK_DIR)/alc_slice_WC.lib $(ALC_BLOCK_DIR)/alc_slice_BC.lib: $(ALC_BLOCK_DIR)/alc_slice.lef ;

# The slice is read from its timing model alone, as the slice reads alc_siso.
# The model has no parameters, so the MAX_COUPLES override of alc_top is
# dropped with a warning. The block was built at 512 couples from its own
# config, the same value the top gives.
ALC_SLICE_ONLY = alc_slice alc_core alc_core_ctrl alc_core_fetch alc_core_crc alc_crc alc_derm \
                 alc_derm_ctrl alc_derm_unpack alc_derm_sum alc_derm_depuncture \
                 alc_enc alc_enc_acc alc_out alc_perm alc_siso alc_siso_fwd alc_siso_acq alc_siso_bound \
                 alc_acs alc_ext
override export VERILOG_FILES := $(filter-out $(patsubst %,$(ALC_HOME)/rtl/%.sv,$(ALC_SLICE_ONLY)),$(VERILOG_FILES))
export SYNTH_SLANG_ARGS = -Wno-error=undefined-param-override

# The slice takes M6 and below over its own area, so the top straps it on M7.
export MAX_ROUTING_LAYER = M7
export PDN_TCL           = $(ALC_HOME)/syn/pdn.tcl
export MACRO_ROWS_HALO_X = 2
export MACRO_ROWS_HALO_Y = 2

# Clock tree latency of the level (ps) for its port delays in
# constraint.sdc: the latest (WC) and earliest (BC) latency its registers
# see. Estimates from the alc_siso tree, not yet read from a tree of this
# level.
export ALC_PORT_LATENCY_IN  = 400
export ALC_PORT_LATENCY_OUT = 150
endif
