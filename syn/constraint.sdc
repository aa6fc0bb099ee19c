# ============================================================================
# constraint.sdc : one 533 MHz clock, ASAP7 times in ps
# ============================================================================

set clock_period 1876

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

create_clock -name clk_i -period $clock_period [get_ports clk_i]

# Jitter and skew margin until the clock tree is built.
set_clock_uncertainty -setup 50 [get_clocks clk_i]
set_clock_uncertainty -hold 10 [get_clocks clk_i]

# ----------------------------------------------------------------------------
# Inputs and outputs
# ----------------------------------------------------------------------------

# The AXI interconnect is given 40 % of the cycle on either side of every
# port (750 ps), which leaves 60 % for the logic between a port and its
# flop. The earliest input arrival is one flop clock-to-output (40 ps) with
# no logic, and an output must stay stable for the hold time of a capturing
# flop (10 ps).
set input_max  750
set input_min  40
set output_max 750
set output_min -10

set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]

# The logic on the far side of a port runs on the same clock tree as this
# level, so port delays count from virtual clocks that carry the tree
# latency of the level (ps, from its config; 0 where no clock tree is
# built). Input arrivals count from the latest latency (WC) and output
# demands from the earliest (BC). That is pessimistic for setup, but
# optimistic for hold on both sides by the WC-to-BC spread of the far tree,
# so the hold of the paths between blocks is closed by the timing run of the
# parent level on the saved block models, at both corners. The latency is a
# source latency, because the flow propagates every clock after the tree is built
# and drops the ideal latency of a propagated clock. Before the tree is
# built, the registers of the level see the same latency as the inputs.
set port_latency_in  [expr {[info exists ::env(ALC_PORT_LATENCY_IN)]  ? $::env(ALC_PORT_LATENCY_IN)  : 0}]
set port_latency_out [expr {[info exists ::env(ALC_PORT_LATENCY_OUT)] ? $::env(ALC_PORT_LATENCY_OUT) : 0}]

create_clock -name clk_in  -period $clock_period
create_clock -name clk_out -period $clock_period
set_clock_latency -source $port_latency_in  [get_clocks clk_in]
set_clock_latency -source $port_latency_out [get_clocks clk_out]
set_clock_latency $port_latency_in [get_clocks clk_i]
set_clock_uncertainty -setup 50 [get_clocks {clk_in clk_out}]
set_clock_uncertainty -hold 10 [get_clocks {clk_in clk_out}]

set_input_delay  -max $input_max  -clock clk_in  $data_inputs
set_input_delay  -min $input_min  -clock clk_in  $data_inputs
set_output_delay -max $output_max -clock clk_out [all_outputs]
set_output_delay -min $output_min -clock clk_out [all_outputs]

# alc_siso block only: in_ready_o follows hi_hold_i and hi_cancel_i, and
# out_valid_o follows hi_cancel_i, without a register, because a hold or
# cancel must stop the step handshakes in the cycle it is asserted.
# hi_hold_i comes from the flops of the CRC pass in alc_core, and hi_cancel_i
# from the CRC result and abort decode of alc_core_ctrl. On the far side the
# ready only pops the fetch queue of alc_core, and the valid loads the
# write-back register and ends the half-iteration in alc_core_ctrl. The
# general budget would charge each feedthrough two interconnect budgets, so
# these outputs get their own.
set handshake_output_max 300
set handshake_outputs [get_ports -quiet {in_ready_o out_valid_o}]
if {[llength $handshake_outputs] > 0} {
  set_output_delay -max $handshake_output_max -clock clk_out $handshake_outputs
}

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------

# At the top, rst_ni is asserted asynchronously and only reaches the reset
# synchronizer, whose own flops time the release. A block below the top
# receives the synchronized reset at its rst_ni, so there the release is
# timed as a data input, with recovery and removal checks at every flop.
if {[current_design] eq "alc_top"} {
  set_false_path -from [get_ports rst_ni]
}
