# ============================================================================
# dma_rd_short.sby : alc_dma read path, short bursts
# ============================================================================

[tasks]
bmc : default
cover : default
prove

[options]
bmc: mode bmc
bmc: depth 13
cover: mode cover
cover: depth 14
prove: mode prove
prove: depth 3
~prove: timeout 900
prove: timeout 1800

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla
prove: smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -D ALC_FORMAL -G MAX_READS=2 -G CLIENT_SLOTS=2 -G MAX_LEN=1 alc_pkg.sv alc_fifo.sv alc_rr_arb.sv alc_ram_1r1w.sv alc_dma_rd.sv alc_fv_dma_rd.sv --top alc_fv_dma_rd
prep -top alc_fv_dma_rd

# The bounded tasks leave out the induction invariants, which the prove task
# of make formal-deep checks.
~prove: delete n:*a_fv_state_*
~prove: opt_clean

[files]
build/formal/src/alc_assert.svh
build/formal/src/alc_pkg.sv
build/formal/src/alc_fifo.sv
build/formal/src/alc_rr_arb.sv
build/formal/src/alc_ram_1r1w.sv
build/formal/src/alc_dma_rd.sv
dv/formal/alc_fv_assume.svh
dv/formal/alc_fv_dma_rd.sv
