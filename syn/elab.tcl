# ============================================================================
# elab.tcl : Yosys structural checks of one build
# ============================================================================

set build_file $::env(BUILD_FILE)

# read and elaborate
yosys read_slang --top alc_top -F $build_file -D SYNTHESIS
yosys hierarchy -check -top alc_top
yosys proc
yosys flatten
yosys opt_clean

# no latch, loop, undriven or multiply driven net
yosys check -assert
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
