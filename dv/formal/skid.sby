# ============================================================================
# skid.sby : alc_skid order, hold, reset and rate proof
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
read_slang -U SYNTHESIS -D ALC_FORMAL alc_skid.sv alc_fv_skid.sv --top alc_fv_skid
prep -top alc_fv_skid

[files]
build/formal/src/alc_assert.svh
build/formal/src/alc_skid.sv
dv/formal/alc_fv_assume.svh
dv/formal/alc_fv_skid.sv
