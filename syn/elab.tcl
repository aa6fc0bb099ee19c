# ============================================================================
# elab.tcl : Yosys structural checks of one build
# ============================================================================

yosys -import

set build_file $::env(BUILD_FILE)

# read and elaborate
read_slang --top alc_top -F $build_file -D SYNTHESIS
hierarchy -check -top alc_top
proc
flatten
opt_clean

# no latch, loop, undriven or multiply driven net
check -assert
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
