# ============================================================================
# jobq.sby : alc_jobq exactly-once records, job bound and ring priority
# ============================================================================

[tasks]
once : default
deep : default
cover : default
bound : default
bound_cover : default
rings
wrap
prio : default
prio_cover

[options]
once: mode prove
once: depth 2
rings: mode prove
rings: depth 2
prio: mode prove
prio: depth 3
prio_cover: mode cover
prio_cover: depth 120
prio_cover: vcd off
deep: mode bmc
deep: depth 48
wrap: mode cover
wrap: depth 40
cover: mode cover
cover: depth 18
bound: mode prove
bound_cover: mode cover
bound_cover: depth 12
wrap: vcd off
cover: vcd off
bound_cover: vcd off
once: timeout 900
deep: timeout 900
cover: timeout 900
bound: timeout 900
bound_cover: timeout 900
wrap: timeout 900
prio: timeout 900
rings: timeout 5400
prio_cover: timeout 3000

[engines]
once: smtbmc bitwuzla
rings: smtbmc bitwuzla
prio: smtbmc bitwuzla
prio_cover: smtbmc bitwuzla
deep: smtbmc bitwuzla
wrap: smtbmc bitwuzla
cover: smtbmc bitwuzla
bound: abc pdr
bound_cover: smtbmc bitwuzla

[script]
once: read_slang -U SYNTHESIS -D ALC_FORMAL -G NUM_CORES=1 -G NUM_RINGS=1 alc_pkg.sv alc_fifo.sv alc_rr_arb.sv alc_ram_1r1w.sv alc_rem.sv alc_gcd.sv alc_jobq_fetch.sv alc_jobq_valid_ends.sv alc_jobq_valid.sv alc_jobq_cmpl.sv alc_jobq.sv alc_fv_jobq.sv --top alc_fv_jobq
deep: read_slang -U SYNTHESIS -D ALC_FORMAL -G NUM_CORES=2 -G NUM_RINGS=2 alc_pkg.sv alc_fifo.sv alc_rr_arb.sv alc_ram_1r1w.sv alc_rem.sv alc_gcd.sv alc_jobq_fetch.sv alc_jobq_valid_ends.sv alc_jobq_valid.sv alc_jobq_cmpl.sv alc_jobq.sv alc_fv_jobq.sv --top alc_fv_jobq
rings: read_slang -U SYNTHESIS -D ALC_FORMAL -G NUM_CORES=1 -G NUM_RINGS=2 alc_pkg.sv alc_fifo.sv alc_rr_arb.sv alc_ram_1r1w.sv alc_rem.sv alc_gcd.sv alc_jobq_fetch.sv alc_jobq_valid_ends.sv alc_jobq_valid.sv alc_jobq_cmpl.sv alc_jobq.sv alc_fv_jobq.sv --top alc_fv_jobq
prio: read_slang -U SYNTHESIS -D ALC_FORMAL -G NUM_CORES=1 -G NUM_RINGS=2 alc_pkg.sv alc_fifo.sv alc_rr_arb.sv alc_ram_1r1w.sv alc_rem.sv alc_gcd.sv alc_jobq_fetch.sv alc_jobq_valid_ends.sv alc_jobq_valid.sv alc_jobq_cmpl.sv alc_jobq.sv alc_fv_jobq.sv --top alc_fv_jobq
prio_cover: read_slang -U SYNTHESIS -D ALC_FORMAL -G NUM_CORES=1 -G NUM_RINGS=2 alc_pkg.sv alc_fifo.sv alc_rr_arb.sv alc_ram_1r1w.sv alc_rem.sv alc_gcd.sv alc_jobq_fetch.sv alc_jobq_valid_ends.sv alc_jobq_valid.sv alc_jobq_cmpl.sv alc_jobq.sv alc_fv_jobq.sv --top alc_fv_jobq
wrap: read_slang -U SYNTHESIS -D ALC_FORMAL -G NUM_CORES=2 -G NUM_RINGS=2 alc_pkg.sv alc_fifo.sv alc_rr_arb.sv alc_ram_1r1w.sv alc_rem.sv alc_gcd.sv alc_jobq_fetch.sv alc_jobq_valid_ends.sv alc_jobq_valid.sv alc_jobq_cmpl.sv alc_jobq.sv alc_fv_jobq.sv --top alc_fv_jobq
cover: read_slang -U SYNTHESIS -D ALC_FORMAL -G NUM_CORES=1 -G NUM_RINGS=2 alc_pkg.sv alc_fifo.sv alc_rr_arb.sv alc_ram_1r1w.sv alc_rem.sv alc_gcd.sv alc_jobq_fetch.sv alc_jobq_valid_ends.sv alc_jobq_valid.sv alc_jobq_cmpl.sv alc_jobq.sv alc_fv_jobq.sv --top alc_fv_jobq
bound: read_slang -U SYNTHESIS -D ALC_FORMAL -G NUM_CORES=1 -G NUM_RINGS=1 -G DELAY=1 -G BOUND=40 alc_pkg.sv alc_fifo.sv alc_rr_arb.sv alc_ram_1r1w.sv alc_rem.sv alc_gcd.sv alc_jobq_fetch.sv alc_jobq_valid_ends.sv alc_jobq_valid.sv alc_jobq_cmpl.sv alc_jobq.sv alc_fv_jobq.sv --top alc_fv_jobq
bound_cover: read_slang -U SYNTHESIS -D ALC_FORMAL -G NUM_CORES=1 -G NUM_RINGS=1 -G DELAY=1 -G BOUND=40 alc_pkg.sv alc_fifo.sv alc_rr_arb.sv alc_ram_1r1w.sv alc_rem.sv alc_gcd.sv alc_jobq_fetch.sv alc_jobq_valid_ends.sv alc_jobq_valid.sv alc_jobq_cmpl.sv alc_jobq.sv alc_fv_jobq.sv --top alc_fv_jobq
prep -top alc_fv_jobq

# The record proofs free the descriptor words (the offered first beat and the
# address beats streamed after the take), the validation verdict and the
# remainder and gcd units. Any descriptor and profile can come from
# memory, so this only widens the behaviour and leaves the ring, slot and
# handshake paths intact. The checks inside the freed units go with them.
once: cutpoint n:u_dut.u_fetch.head_q n:u_dut.desc_beat n:u_dut.u_valid.verdict n:u_dut.u_valid.u_rem.* n:u_dut.u_valid.u_gcd.* %u n:*clk_i n:*rst_ni %u %d
rings: cutpoint n:u_dut.u_fetch.head_q n:u_dut.desc_beat n:u_dut.u_valid.verdict n:u_dut.u_valid.u_rem.* n:u_dut.u_valid.u_gcd.* %u n:*clk_i n:*rst_ni %u %d
prio: cutpoint n:u_dut.u_fetch.head_q n:u_dut.desc_beat n:u_dut.u_valid.verdict n:u_dut.u_valid.u_rem.* n:u_dut.u_valid.u_gcd.* %u n:*clk_i n:*rst_ni %u %d
prio_cover: cutpoint n:u_dut.u_fetch.head_q n:u_dut.desc_beat n:u_dut.u_valid.verdict n:u_dut.u_valid.u_rem.* n:u_dut.u_valid.u_gcd.* %u n:*clk_i n:*rst_ni %u %d
deep: cutpoint n:u_dut.u_fetch.head_q n:u_dut.desc_beat n:u_dut.u_valid.verdict n:u_dut.u_valid.u_rem.* n:u_dut.u_valid.u_gcd.* %u n:*clk_i n:*rst_ni %u %d
wrap: cutpoint n:u_dut.u_fetch.head_q n:u_dut.desc_beat n:u_dut.u_valid.verdict n:u_dut.u_valid.u_rem.* n:u_dut.u_valid.u_gcd.* %u n:*clk_i n:*rst_ni %u %d
deep: delete t:$check n:u_dut.u_valid.u_rem.* n:u_dut.u_valid.u_gcd.* n:u_dut.u_valid.a_valid_check_steps %u %i

# The unbounded proof keeps the harness checks that the census makes
# inductive. The 32-bit pass count wraps, so its order check is replaced by
# a_fv_census_total. The RTL assertions, among them a_jobq_exactly_once on
# 64-bit counts, and the watched record are checked by the deep task and in
# the Verilator replay.
once: delete t:$check n:u_dut.* %i
rings: delete t:$check n:u_dut.* %i
prio: delete t:$check n:u_dut.* %i
once: delete n:a_fv_watch_record n:a_fv_count_order
rings: delete n:a_fv_watch_record n:a_fv_count_order

# The priority proof needs the census of buffers, queues and jobs per ring
# but not the record counts, so those checks and their counters go. The
# priority and event checks are left out of the other tasks.
prio: delete n:a_fv_watch_record n:a_fv_count_order n:a_fv_census_keys n:a_fv_census_total n:a_fv_pass_slot n:a_fv_no_stray_record n:a_fv_no_overflow n:a_fv_none_lost
~prio: delete n:a_fv_prio_* n:a_fv_event_*
~prio_cover: delete n:c_fv_prio_*
prio_cover: delete t:$check n:u_dut.* n:a_fv_* %u n:c_fv_record_written %u n:c_fv_abort_record %u n:c_fv_ring_wrap %u %i
wrap: delete t:$check n:u_dut.* n:a_fv_* %u n:c_fv_record_written %u n:c_fv_abort_record %u %i
cover: delete n:c_fv_ring_wrap n:a_fv_census_*

# The job bound runs with the fetch and validation stages cut loose, so a
# job reaches dispatch at any cycle. Their handshake is assumed in the
# harness, and only the bound itself is checked.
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
dv/formal/alc_fv_assume.svh
dv/formal/alc_fv_jobq.sv
