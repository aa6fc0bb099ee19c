=========================
Allalin-CTC test plan
=========================

1. Approach
===========

The decoder is checked against a bit-true C model (dv/model) that is called
from SystemVerilog over DPI-C. The model computes every half-iteration's
extrinsic values, the decisions, the re-encoded code bits, the statistics and
the completion record of a job. The same model is built as a shared library
for the Python accuracy study, which holds it to a floating-point max-log-MAP
reference.

The top-level testbench (dv/tb) is class-based and runs in Verilator. It
drives alc_top through an AXI4-Lite driver, serves the AXI4 manager port from
a memory model with random latency, backpressure and injected SLVERR
responses, and checks every completion record in a scoreboard. A bound
monitor (tb_core_mon) compares every extrinsic and decision RAM write of
every core with the model, so a mismatch is reported at the half-iteration
where it appears.

Unit testbenches exercise one block at a time with the model or a reference
of their own:

* tb_siso and tb_acs_spread for alc_siso and alc_acs.
* tb_core and tb_perm for alc_core and alc_perm.
* tb_dma for alc_dma with 5 and 17 clients.
* tb_ctrl for alc_csr and alc_jobq with a core stub.
* tb_derm and tb_encout for the slice blocks (alc_derm, alc_enc_acc, alc_enc
  and alc_out).
* alc_ram_tb for the RAM wrappers, behavioural and with the ASAP7 macros.

SymbiYosys proves the properties that random simulation reaches least
easily. Each property is also written as concurrent SVA and replayed in
Verilator from a directed testbench. Mutants are one-line RTL faults kept in
dv/mutants/mutants.tsv, each applied to a copy of the RTL and run against
the test named in its row.

Every test runs on a fixed seed, prints a PASS or FAIL line and stops with a
failure when its cycle watchdog expires.

2. Test targets
===============

The make targets below run the tests. The top-level list with seeds and
cycle limits is dv/tb/tests.list.

=================  ===================================================  ==========================
Target             Tests                                                Build
=================  ===================================================  ==========================
test-model         alc_model_test, float_check.py, alc_dpi_tb           C model, Python, Verilator
test-siso          tb_siso, tb_acs_spread                               Verilator
test-core          tb_perm seeds 1 and 2, tb_core small, reset, crc,    MAX_COUPLES 512 and 2048
                   abort, large, cycles
test-dma           tb_dma random (three seeds), throughput, stall,      5 and 17 clients
                   late_write
test-ctrl          regs, ring0, reject, profswap, cfull, cwerr,         Verilator
                   descerr, abort, abortdone, prio, midreset
test-slice         tb_derm, tb_encout                                   Verilator
test-ram           alc_ram_tb behavioural and macro builds              Verilator
test-top           smoke, noiseless, reject, reset, pingpong, errors,   2 cores with 1,024
                   cwerr, desc_err, abort, watchdog, watchdog_pause,    couples
                   abort_done
test-top           profile_swap, random, memstress                      4 cores with 512 couples
test-top-full      full                                                 16 cores with 2,048
                                                                        couples
perf-top           perf_tput, perf_tput_rep2, perf_tput_rep4,           16 cores with 2,048
                   perf_latency                                         couples
formal             fifo, rr_arb, core_ctrl, dma_wr, dma_rd_short,       SymbiYosys and Verilator
                   dma_rd_long and their Verilator replays
mutants            every enabled row of mutants.tsv                     copies under build/mutants
coverage           test-top list, ctrl, dma, core and slice tests       Verilator with coverage
accuracy           Monte Carlo study against floating point             Python over the C model
=================  ===================================================  ==========================

3. Features and tests
=====================

The table below lists each feature with the tests that check it. A test
named with a target prefix (core, ctrl) is a unit test, and a bare name is a
top-level test.

========================================  =============================================
Feature                                   Tests
========================================  =============================================
Bit-exact extrinsics and decisions        smoke, random, memstress, full, core small,
                                          core large, tb_siso
Noiseless codeword in one iteration       noiseless, core small (noiseless jobs)
Prologue, window and metric carry         core small, core large, tb_siso
Descriptor validation, every cause        reject, ctrl reject
Rings, doorbells and priority             random, ctrl ring0, ctrl prio
Ping-pong halves of every core            pingpong, every tb_core run (overlap count)
Early stop by CRC, stability or either    core crc, core small (stable jobs)
Replica combining and LLR formats         tb_derm, noiseless
Puncturing masks                          tb_derm, core large, random
Re-encoder, packing, CRC and record       tb_encout, noiseless, smoke, random
Ring abort                                abort, ctrl abort, ctrl abortdone, core abort
Every aborted record below PROD at        abort_done
ABORT_DONE
Watchdog timeout                          watchdog
Watchdog held in READY, DECODED and       watchdog_pause
while a record waits for ring space
Profile disabled and rewritten            profile_swap, ctrl profswap
LLR read and decision write SLVERR        errors, tb_dma random
Descriptor read error halts the ring      desc_err, ctrl descerr
Record write error holds PROD             cwerr, ctrl cwerr
Completion ring full                      ctrl cfull, watchdog_pause
Every recursive feedback tap set          random, test-model
Record words 2 and 3 after WRITE_ERR      errors
Reset in mid-traffic                      reset, ctrl midreset, core reset
AXI4 ordering, outstanding reads and W    tb_dma, memstress, formal dma_rd and dma_wr
beats ahead of AW
FIFO and arbiter                          formal fifo and rr_arb, every test
Exclusive ownership of buffer halves      formal core_ctrl
RAM wrappers and ASAP7 macros             alc_ram_tb
Throughput and latency targets            perf_tput, perf_latency
One read client at one beat per clock     tb_dma throughput
Late first write beat delays only itself  tb_dma late_write
Replica throughput cost                   perf_tput_rep2, perf_tput_rep4
Accuracy against floating point           accuracy
========================================  =============================================

4. Corner cases
===============

The corner cases that the requirements name are covered by the tests below.

=============================================  ============================================
Corner case                                    Test
=============================================  ============================================
N = 48 with a 64-couple prologue that wraps    core small (job dvb48_w64_lp64, window 64,
more than once                                 prologue 64)
Circulation entry invalid for N, rejected      reject (cause 5) and ctrl reject. The
before any core is touched                     scoreboard sees the rejection record, but no
                                               test checks that no core was started.
Full-scale replicas of opposite sign           tb_derm (opposite_full, opposite_w4)
Fully punctured positions                      tb_derm (punctured_phase, nothing_sent)
Abort mid-decode while the successor job       core abort, which aborts halves in DECODING
sits in the core's other buffer half           and in READY behind a long job. No test
                                               checks that the other half was occupied at
                                               the moment of the abort.
Early stop at the first half-iteration         core crc (jobs crc8_first to crc32_first)
No convergence by the last half-iteration      core crc (crc_not_converged) and core small
                                               (stable_not_converged)
=============================================  ============================================

5. Cover points
===============

The coverage target reads the cover points from dv/coverage/points.tsv and
fails when one is missed. No SVA cover property is placed in the RTL or in
the top-level testbench, so every point is a count in a test log or a count
of the merged line coverage. The table gives each point and where it is
counted.

===========================  ===============================================  ==========================
Cover point                  Shows                                            Counted in
===========================  ===============================================  ==========================
cp_noiseless_one_iteration   noiseless jobs decode and re-encode cleanly      log of noiseless
cp_reject_every_cause        every validation cause gives its status          log of reject
cp_reject_circulation        the BAD_CIRCULATION verdict is taken             line count, alc_jobq_valid
cp_prologue_wraps_n48        N = 48 with a 64-couple prologue decodes         log of core small
cp_replicas_opposite_full    full-scale replicas of opposite sign combine     log of tb_derm
cp_fully_punctured_phase     a fully punctured phase is unpacked              log of tb_derm
cp_abort_in_decoding         an abort hits a half in DECODING                 log of core abort
cp_abort_successor_ready     an abort hits a half waiting in READY            log of core abort
cp_abort_ring_top            a ring abort completes at the top level          log of abort
cp_stop_first_half           a job stops after its first half-iteration       log of core crc
cp_not_converged             a job runs every half-iteration unconverged      log of core crc
cp_stable_stop               the stability rule stops a job                   logs of tb_core
cp_load_beside_decode        one half loads while the other decodes           logs of tb_core
cp_pingpong_every_core       every core loads while decoding                  log of pingpong
cp_reads_outstanding         at least 4 AXI reads are outstanding             top-level logs
cp_w_before_aw               a W beat arrives before its AW                   top-level logs
cp_reset_mid_traffic         reset is asserted with jobs in flight            log of reset
cp_read_slverr               LLR read and decision write errors complete      log of errors
cp_record_write_error        a record write error holds PROD and retries      log of cwerr
cp_descriptor_read_error     a descriptor read error halts its ring           log of desc_err
cp_watchdog_timeout          the watchdog ends a long job                     log of watchdog
cp_profile_swap              a profile is disabled under queued jobs          log of profile_swap
===========================  ===============================================  ==========================

6. Coverage
===========

The coverage target rebuilds the top-level testbench at 2 and 4 cores and
the ctrl, dma, core and slice unit testbenches with line and user coverage,
runs them, merges the data with verilator_coverage and prints a table per
RTL file. The target fails below 90 % or when a cover point is missed.

A source line counts as covered when every line and branch point attached
to it was hit, which is the rule of the verilator_coverage annotation. The
branch figure counts the if, else and case arms that Verilator records. The
instances and parameter sets of one module are merged by source position.
Files without procedural code (alc_top, alc_dma) carry no point. The ASAP7
macro wrappers are only compiled with ALC_ASAP7_MACROS and are checked by
test-ram alone. Toggle and expression coverage are not measured.

Exclusions are listed in dv/coverage/exclude.tsv, each with its reason.
They are limited to recovery arms of state registers that only ever take
enumerated values.
