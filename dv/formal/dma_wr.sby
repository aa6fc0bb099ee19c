# ============================================================================
# dma_wr.sby : alc_dma write path proof
# ============================================================================

# The bmc task is not run by make formal, because the prove task covers it.
# It gives a trace from reset when the induction step fails.

[tasks]
prove : default
cover : default
bmc

[options]
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc: depth 13
cover: mode cover
cover: depth 12
timeout 900

[engines]
prove: smtbmc bitwuzla
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -D ALC_FORMAL -G MAX_WRITES=2 alc_pkg.sv alc_fifo.sv alc_rr_arb.sv alc_dma_wr.sv alc_fv_dma_wr.sv --top alc_fv_dma_wr
prep -top alc_fv_dma_wr

[files]
build/formal/src/alc_assert.svh
build/formal/src/alc_pkg.sv
build/formal/src/alc_fifo.sv
build/formal/src/alc_rr_arb.sv
build/formal/src/alc_dma_wr.sv
dv/formal/alc_fv_assume.svh
dv/formal/alc_fv_dma_wr.sv
