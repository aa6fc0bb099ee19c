# ============================================================================
# fifo.sby : alc_fifo order and loss proof
# ============================================================================

[tasks]
prove_depth3 prove
prove_depth1 prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12
timeout 400

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
prove_depth3: read_slang -U SYNTHESIS -D ALC_FORMAL alc_fifo.sv alc_fv_fifo.sv --top alc_fv_fifo
prove_depth1: read_slang -U SYNTHESIS -D ALC_FORMAL -G DEPTH=1 alc_fifo.sv alc_fv_fifo.sv --top alc_fv_fifo
cover: read_slang -U SYNTHESIS -D ALC_FORMAL alc_fifo.sv alc_fv_fifo.sv --top alc_fv_fifo
prep -top alc_fv_fifo

[files]
build/formal/src/alc_assert.svh
build/formal/src/alc_fifo.sv
dv/formal/alc_fv_assume.svh
dv/formal/alc_fv_fifo.sv
