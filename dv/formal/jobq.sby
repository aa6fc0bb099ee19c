# ============================================================================
# jobq.sby : alc_jobq exactly-once records and job bound
# ============================================================================

[tasks]
once
cover
bound
bound_cover

[options]
once: mode bmc
once: depth 22
cover: mode cover
cover: depth 18
bound: mode prove
bound_cover: mode cover
bound_cover: depth 12
cover: vcd off
bound_cover: vcd off
timeout 900

[engines]
once: smtbmc bitwuzla
cover: smtbmc bitwuzla
bound: abc pdr
bound_cover: smtbmc bitwuzla

[script]
once: read_slang -U SYNTHESIS -D ALC_FORMAL -G NUM_CORES=2 -G NUM_RINGS=2 alc_pkg.sv alc_fifo.sv alc_rr_arb.sv alc_ram_1r1w.sv alc_rem.sv alc_gcd.sv alc_jobq_fetch.sv alc_jobq_valid.sv alc_jobq_cmpl.sv alc_jobq.sv alc_fv_jobq.sv --top alc_fv_jobq
cover: read_slang -U SYNTHESIS -D ALC_FORMAL -G NUM_CORES=1 -G NUM_RINGS=2 alc_pkg.sv alc_fifo.sv alc_rr_arb.sv alc_ram_1r1w.sv alc_rem.sv alc_gcd.sv alc_jobq_fetch.sv alc_jobq_valid.sv alc_jobq_cmpl.sv alc_jobq.sv alc_fv_jobq.sv --top alc_fv_jobq
bound: read_slang -U SYNTHESIS -D ALC_FORMAL -G NUM_CORES=1 -G NUM_RINGS=1 -G DELAY=1 -G BOUND=40 alc_pkg.sv alc_fifo.sv alc_rr_arb.sv alc_ram_1r1w.sv alc_rem.sv alc_gcd.sv alc_jobq_fetch.sv alc_jobq_valid.sv alc_jobq_cmpl.sv alc_jobq.sv alc_fv_jobq.sv --top alc_fv_jobq
bound_cover: read_slang -U SYNTHESIS -D ALC_FORMAL -G NUM_CORES=1 -G NUM_RINGS=1 -G DELAY=1 -G BOUND=40 alc_pkg.sv alc_fifo.sv alc_rr_arb.sv alc_ram_1r1w.sv alc_rem.sv alc_gcd.sv alc_jobq_fetch.sv alc_jobq_valid.sv alc_jobq_cmpl.sv alc_jobq.sv alc_fv_jobq.sv --top alc_fv_jobq
prep -top alc_fv_jobq

# The job bound runs with the fetch and validation stages cut loose, so a
# job reaches dispatch at any cycle. Their handshake is assumed in the
# harness, and only the bound itself is checked.
bound: cutpoint n:u_dut.u_valid.* n:u_dut.u_fetch.* %u n:*clk_i n:*rst_ni %u %d
bound_cover: cutpoint n:u_dut.u_valid.* n:u_dut.u_fetch.* %u n:*clk_i n:*rst_ni %u %d
bound: delete t:$check n:*.a_* %i
bound_cover: delete t:$check n:*.a_* %i
bound: delete n:a_fv_watch_record n:a_fv_pass_slot n:a_fv_none_lost n:a_fv_no_stray_record n:a_fv_no_overflow n:a_fv_count_order
bound_cover: delete n:c_fv_* n:a_fv_watch_record n:a_fv_pass_slot n:a_fv_none_lost n:a_fv_no_stray_record n:a_fv_no_overflow n:a_fv_count_order

[files]
build/formal/src/alc_assert.svh
build/formal/src/alc_pkg.sv
build/formal/src/alc_fifo.sv
build/formal/src/alc_rr_arb.sv
build/formal/src/alc_ram_1r1w.sv
build/formal/src/alc_rem.sv
build/formal/src/alc_gcd.sv
build/formal/src/alc_jobq_fetch.sv
build/formal/src/alc_jobq_valid.sv
build/formal/src/alc_jobq_cmpl.sv
build/formal/src/alc_jobq.sv
dv/formal/alc_fv_assume.svh
dv/formal/alc_fv_jobq.sv
