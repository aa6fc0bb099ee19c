# ============================================================================
# constraint.sdc : alc_top, drive and load of the top ports
# ============================================================================

source $::env(ALC_COMMON_SDC)

# ----------------------------------------------------------------------------
# Port drive and load
# ----------------------------------------------------------------------------

# The port budgets of the common rules assume a real driver and receiver on
# the far side. Every input but the clock is driven by a BUFx4, and every
# output carries 10 fF, about a receiving buffer and 50 um of wire at the
# flow's signal wire capacitance. Both hold at WC and BC.
set port_driving_cell BUFx4_ASAP7_75t_R
set port_load         10

set_driving_cell -lib_cell $port_driving_cell -pin Y $data_inputs
set_load $port_load [all_outputs]
