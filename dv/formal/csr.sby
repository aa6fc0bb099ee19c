# ============================================================================
# csr.sby : alc_csr event register timing
# ============================================================================

[tasks]
prove : default
cover : default

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 14
cover: vcd off
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -D ALC_FORMAL alc_pkg.sv alc_ram_1rw.sv alc_csr_prof.sv alc_csr_ring.sv alc_csr.sv alc_fv_csr.sv --top alc_fv_csr
prep -top alc_fv_csr

# The profile table RAM is freed, so a table read returns any word. Table
# words never reach the flop registers, so this only widens the behaviour.
cutpoint n:u_dut.u_prof.u_prof_ram.* n:*clk_i n:*rst_ni %u %d

# The RTL checks on the profile references and the RAM port need
# invariants of their own, so they run in the Verilator replay only.
delete t:$check n:u_dut.* %i
prove: delete n:c_fv_*

[files]
build/formal/src/alc_assert.svh
build/formal/src/alc_pkg.sv
build/formal/src/alc_ram_1rw.sv
build/formal/src/alc_csr_prof.sv
build/formal/src/alc_csr_ring.sv
build/formal/src/alc_csr.sv
dv/formal/alc_fv_assume.svh
dv/formal/alc_fv_csr.sv
