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

set_input_delay  -max $input_max  -clock clk_i $data_inputs
set_input_delay  -min $input_min  -clock clk_i $data_inputs
set_output_delay -max $output_max -clock clk_i [all_outputs]
set_output_delay -min $output_min -clock clk_i [all_outputs]

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------

# rst_ni is asserted asynchronously and only reaches the reset synchronizer,
# whose own flops time the release.
set_false_path -from [get_ports rst_ni]
