# ============================================================================
# core_ctrl.sby : alc_core_ctrl half ownership proof
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16
timeout 400

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -D ALC_FORMAL alc_pkg.sv alc_core_ctrl.sv alc_fv_core_ctrl.sv --top alc_fv_core_ctrl
prep -top alc_fv_core_ctrl

[files]
build/formal/src/alc_assert.svh
build/formal/src/alc_pkg.sv
build/formal/src/alc_core_ctrl.sv
dv/formal/alc_fv_assume.svh
dv/formal/alc_fv_core_ctrl.sv
