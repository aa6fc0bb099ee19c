# ============================================================================
# dma_wr.sby : alc_dma write path bounded proof
# ============================================================================

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 13
cover: mode cover
cover: depth 12
timeout 900

[engines]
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
