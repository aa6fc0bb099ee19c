# ============================================================================
# jobq_port.sby : alc_jobq records and job bound across the slice ports
# ============================================================================

[tasks]
once : default
cover : default
bound
bound_cover : default
rings

[options]
once: mode prove
once: depth 2
rings: mode prove
rings: depth 2
cover: mode cover
cover: depth 20
cover: vcd off
bound: mode prove
bound_cover: mode cover
bound_cover: depth 20
bound_cover: vcd off
once: timeout 900
cover: timeout 900
bound: timeout 3600
bound_cover: timeout 900
rings: timeout 5400

[engines]
once: smtbmc bitwuzla
rings: smtbmc bitwuzla
cover: smtbmc bitwuzla
bound: abc pdr
bound_cover: smtbmc bitwuzla

[script]
once: read_slang -U SYNTHESIS -D ALC_FORMAL -G NUM_CORES=1 -G NUM_RINGS=1 -G PORTS=1 alc_pkg.sv alc_fifo.sv alc_rr_arb.sv alc_ram_1r1w.sv alc_rem.sv alc_gcd.sv alc_jobq_fetch.sv alc_jobq_valid_ends.sv alc_jobq_valid.sv alc_jobq_cmpl.sv alc_jobq.sv alc_skid.sv alc_shared_disp.sv alc_fv_jobq_slice.sv alc_fv_jobq.sv --top alc_fv_jobq
rings: read_slang -U SYNTHESIS -D ALC_FORMAL -G NUM_CORES=1 -G NUM_RINGS=2 -G PORTS=1 alc_pkg.sv alc_fifo.sv alc_rr_arb.sv alc_ram_1r1w.sv alc_rem.sv alc_gcd.sv alc_jobq_fetch.sv alc_jobq_valid_ends.sv alc_jobq_valid.sv alc_jobq_cmpl.sv alc_jobq.sv alc_skid.sv alc_shared_disp.sv alc_fv_jobq_slice.sv alc_fv_jobq.sv --top alc_fv_jobq
cover: read_slang -U SYNTHESIS -D ALC_FORMAL -G NUM_CORES=1 -G NUM_RINGS=1 -G PORTS=1 alc_pkg.sv alc_fifo.sv alc_rr_arb.sv alc_ram_1r1w.sv alc_rem.sv alc_gcd.sv alc_jobq_fetch.sv alc_jobq_valid_ends.sv alc_jobq_valid.sv alc_jobq_cmpl.sv alc_jobq.sv alc_skid.sv alc_shared_disp.sv alc_fv_jobq_slice.sv alc_fv_jobq.sv --top alc_fv_jobq
bound: read_slang -U SYNTHESIS -D ALC_FORMAL -G NUM_CORES=1 -G NUM_RINGS=1 -G PORTS=1 -G DELAY=1 -G BOUND=112 alc_pkg.sv alc_fifo.sv alc_rr_arb.sv alc_ram_1r1w.sv alc_rem.sv alc_gcd.sv alc_jobq_fetch.sv alc_jobq_valid_ends.sv alc_jobq_valid.sv alc_jobq_cmpl.sv alc_jobq.sv alc_skid.sv alc_shared_disp.sv alc_fv_jobq_slice.sv alc_fv_jobq.sv --top alc_fv_jobq
bound_cover: read_slang -U SYNTHESIS -D ALC_FORMAL -G NUM_CORES=1 -G NUM_RINGS=1 -G PORTS=1 -G DELAY=1 -G BOUND=112 alc_pkg.sv alc_fifo.sv alc_rr_arb.sv alc_ram_1r1w.sv alc_rem.sv alc_gcd.sv alc_jobq_fetch.sv alc_jobq_valid_ends.sv alc_jobq_valid.sv alc_jobq_cmpl.sv alc_jobq.sv alc_skid.sv alc_shared_disp.sv alc_fv_jobq_slice.sv alc_fv_jobq.sv --top alc_fv_jobq
prep -top alc_fv_jobq

# The record proofs free the descriptor words, the validation verdict and
# the remainder and gcd units as in jobq.sby, and leave out the RTL checks
# of alc_jobq and the priority and event checks, which the ports do not
# change.
once: cutpoint n:u_dut.u_fetch.head_q n:u_dut.desc_beat n:u_dut.u_valid.verdict n:u_dut.u_valid.u_rem.* n:u_dut.u_valid.u_gcd.* %u n:*clk_i n:*rst_ni %u %d
rings: cutpoint n:u_dut.u_fetch.head_q n:u_dut.desc_beat n:u_dut.u_valid.verdict n:u_dut.u_valid.u_rem.* n:u_dut.u_valid.u_gcd.* %u n:*clk_i n:*rst_ni %u %d
once: delete t:$check n:u_dut.* %i
rings: delete t:$check n:u_dut.* %i
once: delete n:a_fv_watch_record n:a_fv_count_order
rings: delete n:a_fv_watch_record n:a_fv_count_order
delete n:a_fv_prio_* n:a_fv_event_* n:c_fv_prio_*
cover: delete n:c_fv_ring_wrap n:a_fv_census_*

# The job bound cuts the fetch and validation stages loose, as in jobq.sby.
bound: cutpoint n:u_dut.u_valid.* n:u_dut.u_fetch.* %u n:*clk_i n:*rst_ni %u %d
bound_cover: cutpoint n:u_dut.u_valid.* n:u_dut.u_fetch.* %u n:*clk_i n:*rst_ni %u %d
bound: delete t:$check n:*.a_* %i
bound_cover: delete t:$check n:*.a_* %i
bound: delete n:a_fv_watch_record n:a_fv_pass_slot n:a_fv_none_lost n:a_fv_no_stray_record n:a_fv_no_overflow n:a_fv_count_order n:a_fv_census_*
bound_cover: delete n:c_fv_* n:a_fv_watch_record n:a_fv_pass_slot n:a_fv_none_lost n:a_fv_no_stray_record n:a_fv_no_overflow n:a_fv_count_order n:a_fv_census_*

[files]
build/formal/src/alc_assert.svh
build/formal/src/alc_pkg.sv
build/formal/src/alc_fifo.sv
build/formal/src/alc_rr_arb.sv
build/formal/src/alc_ram_1r1w.sv
build/formal/src/alc_rem.sv
build/formal/src/alc_gcd.sv
build/formal/src/alc_jobq_fetch.sv
build/formal/src/alc_jobq_valid_ends.sv
build/formal/src/alc_jobq_valid.sv
build/formal/src/alc_jobq_cmpl.sv
build/formal/src/alc_jobq.sv
build/formal/src/alc_skid.sv
build/formal/src/alc_shared_disp.sv
dv/formal/alc_fv_assume.svh
dv/formal/alc_fv_jobq_slice.sv
dv/formal/alc_fv_jobq.sv
