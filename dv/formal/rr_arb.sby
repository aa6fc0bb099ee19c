# ============================================================================
# rr_arb.sby : alc_rr_arb grant and progress proof
# ============================================================================

[tasks]
prove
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
read_slang -U SYNTHESIS -D ALC_FORMAL alc_rr_arb.sv alc_fv_rr_arb.sv --top alc_fv_rr_arb
prep -top alc_fv_rr_arb

[files]
build/formal/src/alc_assert.svh
build/formal/src/alc_rr_arb.sv
dv/formal/alc_fv_assume.svh
dv/formal/alc_fv_rr_arb.sv
