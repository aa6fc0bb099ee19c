# ============================================================================
# dma_rd_long.sby : alc_dma read path, full bursts
# ============================================================================

[tasks]
bmc : default
prove

[options]
bmc: mode bmc
bmc: depth 12
prove: mode prove
prove: depth 3
bmc: timeout 900
prove: timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -D ALC_FORMAL -G MAX_READS=2 -G CLIENT_SLOTS=2 alc_pkg.sv alc_fifo.sv alc_rr_arb.sv alc_ram_1r1w.sv alc_dma_rd.sv alc_fv_dma_rd.sv --top alc_fv_dma_rd
prep -top alc_fv_dma_rd

# The bounded task leaves out the induction invariants, which the prove task
# of make formal-deep checks.
bmc: delete n:*a_fv_state_*
bmc: opt_clean

[files]
build/formal/src/alc_assert.svh
build/formal/src/alc_pkg.sv
build/formal/src/alc_fifo.sv
build/formal/src/alc_rr_arb.sv
build/formal/src/alc_ram_1r1w.sv
build/formal/src/alc_dma_rd.sv
dv/formal/alc_fv_assume.svh
dv/formal/alc_fv_dma_rd.sv
