# ============================================================================
# config.mk : ASAP7 block build of alc_shared, two cores
# ============================================================================

include $(dir $(lastword $(MAKEFILE_LIST)))../asap7.mk

export DESIGN_NAME = alc_shared

# Hardened under a top, the block results must sit where the top looks for
# them, so the top build gives the nickname on the command line.
export DESIGN_NICKNAME = $(or $(ALC_SHARED_NICKNAME),alc_shared)

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------

# Only the shared units are read, so the slice RTL stays out of this build.
ALC_SHARED_ONLY = alc_pkg alc_rst_sync alc_fifo alc_skid alc_rr_arb alc_ram_1rw alc_ram_1r1w \
                  alc_gcd alc_rem alc_csr% alc_jobq% alc_dma% alc_shared% alc_ram_1rw_macro \
                  alc_ram_1r1w_macro

export VERILOG_FILES      := $(filter $(patsubst %,$(ALC_HOME)/rtl/%.sv,$(ALC_SHARED_ONLY)), \
                               $(call alc_sources,alc_layout.f))
export VERILOG_TOP_PARAMS  = NUM_CORES 2 MAX_COUPLES 512

# ----------------------------------------------------------------------------
# Block floorplan and power
# ----------------------------------------------------------------------------

# M7 and above belong to the top, which drops its straps onto the block
# pins on M6, as on alc_slice, whose grid script serves here too: it adds
# the alc_siso grid only where that block is placed.
export MAX_ROUTING_LAYER = M6
export PDN_TCL           = $(ALC_HOME)/syn/alc_slice/pdn.tcl
export MACRO_ROWS_HALO_X = 2
export MACRO_ROWS_HALO_Y = 2

# The macro placer keeps 6 um around each RAM while rows are cut only 2 um
# from it, so that rows run between neighbouring RAMs. Packed halo to halo,
# the RAM wall along the die edge left a clock buffer of the tree with no
# row within reach of the legalizer.
export MACRO_PLACE_HALO = 6 6

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------

# The ports that are also ports of the top get their own delays in the
# level SDC, which reads the rules of every level first.
export SDC_FILE       = $(ALC_HOME)/syn/alc_shared/constraint.sdc
export ALC_COMMON_SDC = $(ALC_HOME)/syn/constraint.sdc

# Clock tree latency (ps) of the registers on the far side of the ports
# that face the slices, for the port delays of syn/constraint.sdc. Each of
# these ports is a register here and a port register of alc_slice there,
# and the top balances its tree at the clock pins of the blocks, so the far
# registers sit at the latency of the slice port registers behind their pin:
# the latest (WC) launches the inputs and the earliest (BC) captures the
# outputs. The figures are those that alc_slice/config.mk takes for its own
# port registers, read from the first tree of the slice, about 430 ps at WC
# and 250 ps at BC. They are estimates until the slice block of the present
# RTL is saved, whose timing models in syn/blocks/alc_slice give the real
# clock-to-output (WC) and setup (BC) figures of those registers.
export ALC_PORT_LATENCY_IN  = 430
export ALC_PORT_LATENCY_OUT = 250

# Clock tree latency (ps) for the ports that are also ports of the top:
# AXI4, AXI4-Lite and irq_o. The top times its ports from the
# latency of the registers behind them, which are the ones of this block,
# so these ports count from the latency of this block's own tree. Estimates
# from the alc_siso tree (about 390 ps at WC), because no tree of this level
# has been built. The BC figure is set below any BC latency expected.
export ALC_TOP_PORT_LATENCY_IN  = 380
export ALC_TOP_PORT_LATENCY_OUT = 150
