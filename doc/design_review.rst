=================================
Allalin-CTC design review record
=================================

1. Method
=========

The microarchitecture was reviewed before design from the requirements and the
plan alone. Concrete cases were worked through the plan step by step, and only
faults that could be shown with a failing case were reported. A second review
of the same kind followed. Every fault and its fix is listed below, with the
test or run that covers it. A row whose test does not exist yet says so.

2. First review
===============

The findings of the first review are listed below.

.. list-table:: First review findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - The prologue start metrics had no storage. At N = 752 with W = Lp = 32 the alpha at position 720 lay in a window bank that decoder 2 overwrote, and at N = 64 with Lp = 64 the acquisition read a boundary word in the cycle window 0 rewrote it.
     - serious
     - Prologues run only in each decoder's first half-iteration. Later half-iterations start from per-decoder carry registers, copied to start registers when the half-iteration begins.
     - test-siso and test-core: N = 48 and 64 with Lp = 64 over several iterations, bit-exact against the model
   * - DR-2
     - The CRC early-stop pass had no slot. Run serially it cost 94 cycles per half-iteration, and overlapped it read decisions the next half-iteration had already rewritten.
     - serious
     - The pass overlaps the next half-iteration's first forward window, which holds its first write until the pass ends. On a pass the next half-iteration is cancelled with nothing written.
     - test-core: CRC early stop at the first half-iteration and no convergence by the last, bit-exact against the model
   * - DR-3
     - A profile rewritten between validation and dispatch let a job decode with tables it was never validated against and report OK.
     - serious
     - A reference is held from the enabled check until the job's own copy of the profile is complete. Tables are writable only while disabled and unreferenced.
     - test-ctrl profswap and test-top profile_swap: a profile disabled and rewritten while descriptors of it wait
   * - DR-4
     - Descriptor reads outstanding at abort or halt either moved a reprogrammed ring's index or left passed descriptors without a record.
     - serious
     - The consumer index advances only as data returns in order while the ring runs. Late data is dropped. Abort completion and ring reprogramming wait for zero outstanding reads.
     - test-ctrl abort and descerr, test-top abort and desc_err, and the exactly-once proof of alc_jobq: proved by k-induction at one core and one ring and bounded at depth 48 with two cores and two rings (make formal), proved with two rings (make formal-deep)
   * - DR-5
     - A completion write error still advanced the producer index, so software read a stale record.
     - serious
     - The producer index is held, slot and tag are latched, record writes stop and the interrupt is raised. Clearing the error retries the record.
     - test-ctrl cwerr and test-top cwerr
   * - DR-6
     - The watchdog fired on legitimate back-pressure (full completion ring, waiting for the decoder).
     - serious
     - The watchdog counts from dispatch to record hand-over and pauses while READY and while the record waits for ring space.
     - test-top watchdog (TIMEOUT under a short limit) and watchdog_pause (jobs held in READY and with the completion ring full past the limit, all completing OK), and the job bound of 40 cycles proved on an abstracted single core (make formal, jobq task bound)
   * - DR-7
     - The latency budget assumed the re-encoder off and missed the target with it on (11,934 cycles).
     - serious
     - Pass 1 is accumulated during decoding, pass 2 runs on two read streams after it, and the output is packed as pass 2 reads. Budget 10,862 cycles.
     - make perf-top, test perf_latency: 10,823 cycles with the re-encoder on
   * - DR-8
     - Validation accepted non-bijective permutations (N = 750 with the N = 752 parameters reaches 598 addresses).
     - serious
     - ARP bijection check at validation, by a sequential binary gcd and the residues mod 4.
     - test-model and test-ctrl reject: N = 750 with the N = 752 parameters. test-top reject: N = 200 with the N = 752 parameters
   * - DR-9
     - The two-core 512-couple layout exceeded about 60,000 cells with small arrays in flops.
     - serious
     - Arrays of 1,024 bits or more sit behind macro-capable wrappers, write staging is shared, and the first synthesis reports cells per unit.
     - make pnr-synth cell report per unit: 222,402 cells at two cores, 89,902 and 89,367 in the slices and 43,133 in alc_shared, on the RTL before the completion-ring refusal. A slice stays above 60,000 cells, so alc_siso is laid out as a block of its own (doc/implementation.rst section 2).
   * - DR-10
     - Window boundaries start at zero in the first iteration and may cost accuracy at rate 6/7.
     - open
     - Measured with the bit-true model against floating-point max-log-MAP before the window schedule is final.
     - make accuracy-probe first gave 0.12 dB (rate 4/5) and 0.09 dB (rate 6/7) at W = 32 with fewer frame errors, so boundaries stay zero in the first iteration. The full study (make accuracy) gives 0.13 and 0.12 dB at W = 32 against 0.15 dB.
   * - DR-11
     - The read-capacity line of the budget was wrong, and four 8-bit replicas need 1.38 beats per clock.
     - minor
     - Budget corrected. The throughput point uses one replica, and the specification states the replica cost.
     - make perf-top (perf_tput_rep2 and perf_tput_rep4): 988.4 Mbit/s with two replicas and 589.0 Mbit/s with four, where the read port carries 0.82 beats per clock

3. Second review
================

The second review's cases are listed below.

.. list-table:: Second review findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R2-1
     - Sixteen cores draining together each took a shared write-staging slot for re-encoded data and then needed a second for decisions. All eight slots were held by partial bursts and no burst could complete.
     - serious
     - A writer asks for the bus only with a complete burst in its own buffer. alc_dma parks one accepted request per client and issues its AW only when the first beat is offered, so a parked request holds no write slot and no shared resource is held while data is awaited. A gap inside a burst only delays that burst and the W channel behind it.
     - make perf-top (16 cores draining mother-rate output together), test-dma late_write and write_gap, and the bounded alc_dma write proof of make formal, in which write clients may leave gaps of any length inside a burst (section 10 of the test plan)
   * - R2-2
     - A profile was disabled and rewritten during the gcd step of a validation that had not yet taken its reference, and the job used the new tables.
     - serious
     - The reference is taken in the cycle the profile is seen enabled, before any table word is read, and dropped after the job's own copy.
     - test-ctrl profswap, second phase, and the same-cycle take and disable case
   * - R2-3
     - With the completion ring full, a job waiting for its core's re-encoder and output unit (held by the other half's finished job) kept counting its watchdog and was aborted.
     - serious
     - The watchdog also pauses while the job waits for the re-encoder and output unit held by the other half.
     - test-top watchdog_pause: every core holds a decoded job without output for 16,600 cycles against a limit of 14,336 with the completion ring full, and every job completes OK
   * - R2-4
     - The latency budget omitted the loading time left after the last LLR beat, about 669 cycles at rate 6/7, which pushes the latency to about 11,531 cycles.
     - serious
     - alc_derm writes a couple pair per cycle into input RAM words of two couples. With one couple per cycle the last beat arrived when loading was nearly done only for long streams. At rate 6/7 with 4-bit values about 400 cycles of loading followed it, and the latency was 11,572 cycles with W = 64 and 11,188 with W = 32. At W = 32 the first extrinsic write now comes 216 cycles after the last beat instead of 527, and not sooner, because alc_derm paces its reads by the beats it has taken, so the faster load also brings the last read forward. Measured 11,261 and 10,877 cycles for those two cases, 10,845 at rate 4/5 and 10,828 at rate 6/7 with 6-bit values, and 11,207 at rate 1/3 with W = 64 (make perf-top). The figures before the change were measured with the same tests on the 16-core testbench of the earlier RTL.
     - make perf-top, tests perf_latency_r45, perf_latency_r67, perf_latency_r67_w4, perf_latency_4b_r67 and perf_latency_w64, and make test-slice, tb_derm case rate67_tail
   * - R2-5
     - Training window boundaries in the first iteration, the fallback for a missed accuracy target, does not fit two window banks.
     - moderate
     - No change. The accuracy target is met with zero boundaries, so the fallback is not built and two banks stay.
     - make accuracy-probe, then make accuracy

4. Review of the area and timing changes
========================================

The changes made to meet the cell budgets and the clock were reviewed in the
same way: the decoder core CRC pass and decision RAMs, the SISO branch
tables and acquisition start, the output beat path, the descriptor store and
ABORT_DONE rule of the job queue, and the AXI4 manager's read buffer and
write parking. The findings are listed below.

.. list-table:: Area and timing change findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R3-1
     - With five read clients, two clients each issue 16 bursts of 16 beats and hold rd_ready_o low. All 32 reorder slots are then reserved and the other clients fall from 1.0 to 0.08 beats per clock, although the unit description said a stalled client stalls only itself.
     - minor
     - A read client may leave a beat untaken only while it has at most four bursts in flight (HOLD_BURSTS), which the assertion a_hold_rule checks at every client port, so up to four such clients leave the others the full AXI read limit. alc_derm and alc_jobq keep at most four bursts in flight.
     - tb_dma stall and hold, with one, two and four held clients (make test-dma)
   * - R3-2
     - CRC early stop at N = 2,036, W = 32, Lp = 32: later half-iterations take 2,303 cycles against 2,085 without early stop, so the hold costs 218 cycles against the planned N/8 - (W + D) = 198.5. The SISO stops backward issue for the whole hold instead of only the first write.
     - minor
     - The pass reads the second decision copy, in rows of 16 couples on a port that no decision write uses, and follows the writes of decoder 1. Only a half-iteration after decoder 2 is held, by at most ceil(N/16) - W cycles. Listed in the known issues.
     - make test-core, test crc (budget lines at N = 752 and MAX_COUPLES)


5. Review of later changes
==========================

The changes made after the area and timing review were reviewed in the same
way. They are the streamed descriptor address beats, the held address bits,
the slot taken from the consumer index and the narrowed counters of
alc_jobq, the one-record completion queue, the registered read fetch
arbiter of alc_dma, the package function that cuts job addresses to their
kept bits, and the port constraints of syn/constraint.sdc. Every case below
was worked by reading the RTL and the constraints. On the reviewed RTL,
make test-ctrl, make test-dma and the jobq and dma_rd_short proofs of
make formal were run with the new assertions on, and they passed. No case
was run on its own.

Descriptor fetch and validation. A descriptor taken in cycle T is read from
its buffer in cycles T+1 to T+3 and reaches validation in T+2 to T+4, and
nothing is offered before T+5. The address beats therefore come without gaps
and never overlap the next descriptor, and validation waits for the last beat
before its verdict. The cases worked were a descriptor rejected on entry (read
error, aborted ring, bad length, disabled profile), a burst captured from
memory while beats are read out, a lower ring overtaking a waiting descriptor,
and a ring stopped, halted by a read error or resized while its reads were in
flight. In each case the kept bursts of a ring arrive in slot order from its
consumer index, so the slot taken from that index is the slot that was read.
At most 2 NUM_CORES + 3 jobs can be open at once (the job in validation, the
held job, two halves per core and the queued record), which the narrowed job
counters hold. Since the block ports were registered, up to four finished
records of each core also wait in the port buffers, so up to (2 + 4) NUM_CORES
+ 3 jobs can be open, which the counters, now sized for (2 + 4) NUM_CORES + 8,
still hold. With MAX_COUPLES 512 a P0 or Q above 1,023 no longer fits the
remainder operands, but the range check uses the full width and rejects it as
BAD_PERMUTATION. No fault was found.

Completion queue. Records offered in the same cycle by two cores of
different rings are written one after the other, and each lowers the job
count of its own ring. A record write answered with an error while the next
record is offered leaves the failed record at the head with the producer
index held. The next core keeps its record, and its watchdog is paused
because the record is offered and not taken. No fault was found.

Read fetch of alc_dma. The cases worked were every client requesting in the
same cycle with 31 of the 32 reorder slots in use, a beat fetched for a
client that cannot take it (held, or dropped with the fetch position and
beat count of that client restored when another client is served), a single
client at one beat per clock, and a stalled client that is served again once
its output register empties. No fault was found.

Job address bits. At ADDR_WIDTH 40 an address of 2^40 - 16 keeps every bit
through validation, the held job and dispatch, and 2^40 is rejected. The
same case shows the fault R4-1, which is older than the reviewed changes.

Port constraints. The reasons given for the three exceptions hold in the
RTL. in_step_i and in_meta_i of alc_siso are driven only by the three-entry
step queue of alc_core_fetch through its read select. in_ready_o drives only
the pop of that queue, which reaches the next state of its read pointer and
count, while the issue credit uses the registered count. At the top, rst_ni
reaches only alc_rst_sync, and alc_slice and alc_siso receive the
synchronized reset. OpenSTA checks recovery and removal by default, and
current_design returns the name of the linked top in OpenSTA and OpenROAD,
which was checked on a small netlist. No fault was found.

The fault found is listed below.

.. list-table:: Later change findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R4-1
     - At ADDR_WIDTH 40, a job with DEC_ADDR = 2^40 - 16 and N = 752 passes validation, because section 9.1 of the interface specification checks only the start of each stream, and section 7.2 places its 12 decision beats at consecutive addresses from DEC_ADDR. alc_out and alc_derm count addresses in 48 bits and alc_dma keeps only the low ADDR_WIDTH bits, so beats 2 to 12 are predicted to be written at 0x0 to 0xAF. The LLR and re-encoded streams wrap in the same way.
     - minor
     - Validation now checks the end of every used stream with the lengths of section 9.1 of the interface specification, and rejects a stream that runs past 2^ADDR_WIDTH with BAD_ADDRESS before any core is touched.
     - ctrl test addrend (make test-ctrl), top-level test addr_stream_end (make test-top), and the C model's own checks (make test-model)


6. Review of the port, split and stream-end changes
===================================================

The registered step input of alc_siso, its split into alc_siso_fwd,
alc_siso_acq and alc_siso_bound, the read hold rule of alc_dma and the
stream-end check of validation were reviewed in the same way, by reading the
RTL, the specification and the constraints. test-core was also run on a copy
of the reviewed RTL (tests cycles, abort, crc and small), and it passed.

alc_siso. A step accepted in cycle t is applied by the forward recursion and
written to its window bank in t+3, and to the head buffer in t+1. A cancel
one to four cycles after the last forward step suppresses every later
window and carry write, because the flush lasts at least eight cycles, and
a write that lands before the cancel does no harm because the job ends. The
window refill rule still holds with the later write, since the address is
chosen at the accept and the backward reads only move down. The earliest
start after a cancel finds every pipeline drained. N = 48 with a 64-couple
prologue stores every head position before it is read. No fault was found
in the RTL. The fault in the constraints is listed below.

Read hold rule. alc_derm counts its bursts from request to last beat, the
same span as the check in alc_dma_rd, and keeps at most four. alc_jobq
keeps at most four and takes every beat. Eight loading alc_derm units that
hold data back at once fill the 32 reorder slots and stop the other clients
until one of them takes a beat, which the unit description states. No fault
was found.

Stream ends. The transmitted count T is formed as q times the count of one
period plus the count below N mod PERIOD, which matches the data layouts for
LLR widths 4 to 8, every replica, the decisions and both re-encoding modes.
The registers hold their values at 512 and 2,048 couples, a stream ending
exactly at 2^ADDR_WIDTH is accepted and one beat more is rejected, and the
check order is unchanged. No fault was found.

The fault found is listed below.

.. list-table:: Port, split and stream-end findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R5-1
     - A combinational path crossed the alc_siso block twice. hi_cancel_i reached out_valid_o, which in alc_core formed the pipeline tail and the CRC start, whose hold in alc_core_crc reached hi_hold_i and then in_ready_o. The block constraints allow each feedthrough 776 ps, so the two in series left 324 ps for all the logic of the slice on that path, and the constraint comment named the wrong sources of both inputs.
     - minor
     - The CRC hold now starts the cycle after the pass is started and comes from flops alone. alc_siso has emitted every result by then, so nothing needs holding in that cycle. The constraint comment names the real sources.
     - make test-core (test crc, bit-exact against the model), and the alc_slice level of make pnr (make pnr-slice), which meets setup at both corners


7. Review of the registered block ports
=======================================

The registered ports between alc_shared and the slices, alc_skid and the
dispatch promise of alc_slice were reviewed in the same way. Dispatch, idle
and busy status, records, abort, the watchdog, reset, write responses and
the read hold rule were worked cycle by cycle through doc/units.rst and the
RTL. No case lost, repeated or misrouted a job or a record. The findings are
listed below.

.. list-table:: Registered block port findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - PR-1
     - The shared-side dispatch assertion compared the job queue's valid with the ready the job queue picks from, so it held by construction. A second job sent to a core before the first was taken could not fire it.
     - minor
     - The dispatch and status registers moved into alc_shared_disp, whose checks compare every send with the slice's disp_ready_o at the port, and with a pending flag and the send of the cycle before.
     - mutant row 79 (hold-off cut to one cycle), killed by make test-top, where a_shared_disp_port_ready and a_slice_disp_promised fire in noiseless
   * - PR-2
     - The job-queue proof drove each core through a plain valid/ready stub, so exactly-once completion and the job bound were not proved across the port registers, the two-cycle status delay or the record buffers.
     - minor
     - The proof harness of alc_jobq places the real alc_shared_disp, both record skid buffers and a slice model that keeps the dispatch promise between alc_jobq and each core stub. Its coverage is stated in doc/verification.rst section 16.8.
     - make formal, jobq_port once (one core, one ring); make formal-deep, jobq_port rings (two rings) and bound (112 cycles). Two cores did not close.
   * - PR-3
     - For two cycles after a core's last half frees, alc_jobq still sees the core busy, so a job picked then goes to the free half of a busy core and waits a whole decode while an idle core exists.
     - minor
     - None in the pick. The two-cycle view is specified in doc/interface.rst section 5.3, and its cost, at most one decode of 67,456 cycles at N = 2,048 and 16 iterations, is given in doc/verification.rst section 3.
     - make test-top, test spec_dispatch_race: no race in 1,536 random dispatches over 16 seeds, and the release sweep shows the two-cycle window
   * - PR-4
     - The slice reached 58,547 cells at global route against the 60,000-cell limit before detailed route and hold repair, with about 885 cells in each slice-side port buffer.
     - minor
     - No smaller port design was built. The hold repair after the clock tree of the slice takes the HB hold cells of the library before BUFx2 (syn/alc_slice/cts_hold.tcl), which keeps the level under the limit.
     - make pnr-slice at 1e6a879: 57,402 cells after detailed route
