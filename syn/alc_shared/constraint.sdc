# ============================================================================
# constraint.sdc : alc_shared, top ports from the block's own tree
# ============================================================================

source $::env(ALC_COMMON_SDC)

# ----------------------------------------------------------------------------
# Ports of the top
# ----------------------------------------------------------------------------

# The AXI4, AXI4-Lite and interrupt ports lead straight to ports of the top,
# not to a slice port register. The top times its ports from the latency of
# the registers behind them, which sit in this block, so here they count
# from this block's own tree latency instead of that of the slice port
# registers. The budgets of the common rules are kept. Each delay below
# replaces the one from clk_in or clk_out on the same port.
create_clock -name clk_top_in  -period $clock_period
create_clock -name clk_top_out -period $clock_period
set_clock_latency -source $::env(ALC_TOP_PORT_LATENCY_IN)  [get_clocks clk_top_in]
set_clock_latency -source $::env(ALC_TOP_PORT_LATENCY_OUT) [get_clocks clk_top_out]
set_clock_uncertainty -setup 50 [get_clocks {clk_top_in clk_top_out}]
set_clock_uncertainty -hold 10 [get_clocks {clk_top_in clk_top_out}]

set top_inputs  [get_ports {s_axil_*_i m_axi_*_i}]
set top_outputs [get_ports {s_axil_*_o m_axi_*_o irq_o}]

set_input_delay  -max $input_max  -clock clk_top_in  $top_inputs
set_input_delay  -min $input_min  -clock clk_top_in  $top_inputs
set_output_delay -max $output_max -clock clk_top_out $top_outputs
set_output_delay -min $output_min -clock clk_top_out $top_outputs

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------

# rst_ni of this block is the asynchronous reset of the top and only reaches
# the reset synchronizer, so it is left untimed as at the top. The
# synchronized reset leaves through rst_no, a register output timed like the
# other slice ports.
set_false_path -from [get_ports rst_ni]
