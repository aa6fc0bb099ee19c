===========================
Allalin-CTC unit interfaces
===========================

1. Hierarchy
============

alc_top instances one alc_shared and NUM_CORES alc_slice wrappers. The
layout places the alc_slice and alc_shared blocks side by side at the top
level. alc_shared holds the reset synchronizer, alc_csr, alc_jobq,
alc_dma and alc_shared_disp, and registers every port towards the slices
(section 4). alc_shared_disp holds the dispatch and status registers.
alc_jobq contains alc_jobq_fetch, alc_jobq_valid and alc_jobq_cmpl, and
alc_jobq_valid contains alc_rem, alc_gcd and the stream-end check
alc_jobq_valid_ends (section 3). Each alc_slice contains alc_derm, alc_core,
alc_enc_acc, alc_enc and alc_out. alc_derm contains alc_derm_ctrl,
alc_derm_unpack, alc_derm_sum and alc_derm_depuncture (section 9). alc_core
contains alc_siso and one alc_perm. alc_siso contains the forward pass
(alc_siso_fwd), the backward prologue (alc_siso_acq), the boundary RAM
(alc_siso_bound), the backward recursion and alc_ext. Each of the three
children holds one alc_acs. alc_enc contains its own alc_perm.

.. code-block:: text

   alc_top
   |-- alc_skid x 10 ------ port register stage, one per bus channel
   |-- alc_shared
   |   |-- alc_rst_sync
   |   |-- alc_csr ------------ AXI4-Lite subordinate, profile RAM
   |   |-- alc_jobq ----------- rings, validation, dispatch, records
   |   |   |-- alc_jobq_fetch --- descriptor prefetch and queues per ring
   |   |   |-- alc_jobq_valid --- descriptor checks, profile copy
   |   |   |   |-- alc_rem
   |   |   |   |-- alc_gcd
   |   |   |   `-- alc_jobq_valid_ends - stream lengths, end addresses
   |   |   `-- alc_jobq_cmpl ---- record queue, completion ring writes
   |   |-- alc_dma ------------ AXI4 manager, client 0 = jobq, client 1+c = slice c
   |   |-- alc_shared_disp ---- dispatch and status ports of every slice
   |   `-- alc_skid [c] x 5 --- record and memory client ports of slice c
   `-- alc_slice [c]
       |-- alc_skid x 5 ------- record and memory client ports
       |-- alc_derm ----------- LLR fetch and unpack into the LOADING half
       |   |-- alc_derm_ctrl
       |   |-- alc_derm_unpack
       |   |-- alc_derm_sum
       |   `-- alc_derm_depuncture
       |-- alc_core ----------- halves, input, extrinsic and decision RAMs
       |   |-- alc_perm
       |   `-- alc_siso ------- window schedule, window RAMs, backward pass
       |       |-- alc_siso_fwd --- forward pass and window writes
       |       |   `-- alc_acs
       |       |-- alc_siso_acq --- head RAM and backward prologue
       |       |   `-- alc_acs
       |       |-- alc_siso_bound - boundary RAM, start prefetch, carry
       |       |-- alc_acs
       |       `-- alc_ext
       |-- alc_enc_acc -------- pass 1 accumulators fed by decision writes
       |-- alc_enc ------------ pass 2, punctured or mother-rate bits, errors
       |   `-- alc_perm
       `-- alc_out ------------ packing, CRC, output writes, record

Shared leaves are alc_fifo, alc_rr_arb, alc_rst_sync, alc_skid,
alc_ram_1rw, alc_ram_1r1w and alc_crc. Every RAM of 1,024 bits or more is an
alc_ram_1rw or alc_ram_1r1w instance. alc_ram_1r1w has a write bit mask
(wmask_i, all ones when left open), through which alc_core writes one couple
into a decision row of 8 or 16 couples.

alc_skid is a two-entry buffer for one valid/ready link. Every output,
in_ready_o included, comes straight from a flop, and it passes one transfer
per clock while its output is taken. A transfer taken while the output
register is full and not taken waits in the second entry, and in_ready_o
falls in the next cycle. Each crossing of an alc_skid adds one cycle.

alc_top places a register stage at its ports. Each of the five AXI4-Lite and
five AXI4 channels crosses an alc_skid, and irq_o is driven by a flop. Every
top output then comes from a flop and every top input lands on one, which
gives the wires between the pins and alc_shared a whole cycle. The stage
passes one transfer per clock on every channel and adds one cycle each way.
A request reaches alc_shared one cycle after the pin takes it, and a
response or interrupt leaves one cycle after alc_shared drives it. The stage
is reset by the synchronized reset from alc_shared, and none of its ready
outputs rises before alc_shared leaves reset.

The AXI4-Lite write address and data buffers hand a write to alc_shared only
after the response of the write before it has been taken at the pin. The
B buffer would otherwise take that response while the pin holds it, and the
next write would act before the cycle ahead of its own BVALID. Two flags
(axil_aw_busy_q and axil_w_busy_q) are set when alc_shared takes the address
and the data and cleared when the response is taken at the pin, so back to
back register writes are four cycles apart at best.

Every port between alc_slice and alc_shared runs from a flop to a flop. The
only logic on these paths sits at the capture end, in front of the flops.
The valid and ready inputs of each alc_skid drive its load enables, and its
data input passes one 2:1 select in front of the output register.
disp_valid_i of alc_slice enables its dispatch register and enters the next
values of its disp_ready_o, idle_o and busy_o flops. The reset of the slices
is the output of the synchronizer in alc_shared.

Every port below uses the types of alc_pkg. A valid/ready pair transfers when
both are high, and valid, once high, stays high with stable payload until the
transfer. The dispatch port of alc_slice is the one exception (section 4).

2. Memory client ports of alc_dma
=================================

Client 0 is alc_jobq and client ``1 + c`` is slice ``c``. The client index is
the AXI ID. Each client has one read port and one write port.

alc_jobq is connected to alc_dma directly. Slice ``c`` reaches its client
port through two alc_skid buffers on each of its four handshakes (read
request, read beat, write request and write beat), one in alc_shared and
one in alc_slice, and its write responses pass one flop in each module.
Every request, beat and write response of a slice therefore crosses two
registers between alc_dma and alc_derm or alc_out. The rules of this
section apply at the ports of alc_dma, where the client of a slice is its
buffer in alc_shared. The signals of a read client port are listed below.

.. list-table:: Read client port (per client)
   :header-rows: 1

   * - signal
     - dir at client
     - meaning
   * - rd_req_valid_o, rd_req_ready_i
     - out, in
     - request handshake
   * - rd_req_o (alc_mem_req_t)
     - out
     - 16-byte aligned address and AXI length (beats minus 1), never crossing 4 KB
   * - rd_valid_i, rd_ready_o
     - in, out
     - data beat handshake
   * - rd_beat_i (alc_rd_beat_t)
     - in
     - data, last beat of the burst, error (response other than OKAY)

Beats return to a client in its own request order. A single client that
keeps rd_ready_o high receives one beat per clock. The fetch arbiter sees
rd_ready_o one cycle late, so a client that left a beat untaken in the
previous cycle is served only while no other client has beats waiting.

A read burst is in flight at a client port from the cycle its request is
accepted until its last beat is taken. The two limits below apply to every
client and are parameters of alc_dma.

.. list-table:: Read bursts a client may have in flight
   :header-rows: 1

   * - parameter
     - value
     - rule
   * - CLIENT_SLOTS
     - 16
     - bursts in flight at any time, enforced by alc_dma, which holds rd_req_ready_i low at the limit
   * - HOLD_BURSTS
     - 4
     - bursts in flight while rd_valid_i is high and rd_ready_o is low, checked by the assertion a_hold_rule of alc_dma_rd

A client with more than four bursts in flight must therefore take every
beat in the cycle it is offered. Each burst in flight holds one slot of the
reorder buffer until its last beat leaves the buffer, and the buffer holds
MAX_READS + CLIENT_SLOTS bursts (32). A client that stops taking data holds
at most four slots, and the other clients keep the slots given in the table
below for k such clients.

.. list-table:: Slots left to the other clients
   :header-rows: 1

   * - clients that hold data back (k)
     - slots left, 32 - 4k
     - reads the others can have outstanding
   * - 1 to 4
     - 28 to 16
     - 16, the AXI read limit
   * - 5 to 7
     - 12 to 4
     - 12 to 4
   * - 8 or more
     - 0
     - none until one of the k clients takes a beat

While at most four clients hold data back, the other clients read at the
rate they reach without them, so one client alone still takes one beat per
clock at a memory latency of 200 cycles. make test-dma checks both with two
and with four clients held at the limit (tests stall and hold). The held
data stays in the buffer and is delivered in order once its client takes
beats again. Eight clients that hold data back at the same time, which only
builds of more than eight clients allow, stop every other client.

The block's own clients keep the rule at all times. alc_jobq never has more
than four bursts in flight and takes every beat as it arrives. alc_derm never
has more than four bursts in flight at its own port, and it leaves a beat
untaken only while it unpacks the beats it already holds. A burst of a slice
enters flight at alc_dma later than at alc_derm, because its request crosses
both request buffers first, and it leaves flight at alc_dma earlier, because
the buffer in alc_shared takes its last beat before alc_derm does. A slice
therefore never has more bursts in flight at alc_dma than alc_derm has at its
own port, and the buffers cannot break the rule. They delay the hold instead.
A slice leaves a beat untaken at alc_dma only after alc_derm has stopped
taking beats and the four beat registers between them are full. While alc_derm
takes every beat, the buffers pass one beat per clock. These statements follow
from the RTL and have not been measured with the buffers in place. The
assertion a_hold_rule checks the rule in every simulation that contains
alc_dma. The signals of a write client port are listed below.

.. list-table:: Write client port (per client)
   :header-rows: 1

   * - signal
     - dir at client
     - meaning
   * - wr_req_valid_o, wr_req_ready_i
     - out, in
     - burst request handshake
   * - wr_req_o (alc_mem_req_t)
     - out
     - 16-byte aligned address and AXI length, never crossing 4 KB
   * - wr_valid_o, wr_ready_i
     - out, in
     - data beat handshake, beats of requests in request order
   * - wr_beat_o (alc_wr_beat_t)
     - out
     - data and last; every byte strobe is set
   * - wr_rsp_valid_i, wr_rsp_err_i
     - in, in
     - one response per burst, in request order, error for any response other than OKAY

A client raises wr_req_valid_o only when every beat of that burst is ready
in its own buffer. Once its first beat has been accepted, it should present
the rest without a gap, because the burst and the W channel behind it wait
for every beat. alc_dma takes a beat only in a cycle where wr_valid_o and
wr_ready_i are both high, so a gap only delays them and no data is lost or
repeated. The first beat may come any number of cycles after the request is
accepted. alc_dma parks one accepted request per client and issues its AW
only when the first beat is offered, so a late first beat delays only its
own client. A parked request holds no write slot, which keeps 16 cores from
deadlocking on the eight write slots.

alc_out keeps the write rules at its own port. Its request and its beats
cross separate buffers of the same depth, and an alc_skid passes beats
without a gap while its output is taken, so the rules also hold at the port
of alc_dma. This follows from the RTL and has not been measured.

3. alc_csr and alc_jobq
=======================

The links from alc_csr to alc_jobq are listed below.

.. list-table:: alc_csr towards alc_jobq
   :header-rows: 1

   * - signal
     - dir at csr
     - meaning
   * - ring_cfg_o[4] (alc_ring_cfg_t)
     - out
     - base, log2 size, producer index, enable, abort request (held until abort done)
   * - ring_stat_i[4] (alc_ring_stat_t)
     - in
     - consumer index, active, halted, abort busy
   * - cring_cfg_o (alc_cring_cfg_t)
     - out
     - completion ring base, log2 size, consumer index, enable
   * - cring_prod_i[16]
     - in
     - completion ring producer index
   * - cring_writing_i
     - in
     - a record write is outstanding (completion ring STATUS.WRITING)
   * - prof_rd_valid_i, prof_rd_ready_o, prof_rd_addr_i[10]
     - in, out, in
     - profile word read request, address {profile, word offset / 4}
   * - prof_rd_data_valid_o, prof_rd_data_o[32]
     - out, out
     - read data, in request order, one word per request
   * - prof_enabled_o[8]
     - out
     - profile enable bits
   * - prof_take_i, prof_take_idx_i[3]
     - in, in
     - take one reference on a profile
   * - prof_drop_i, prof_drop_idx_i[3]
     - in, in
     - drop one reference
   * - wdog_limit_o[32]
     - out
     - watchdog limit in cycles, 0 disables
   * - irq_event_i (alc_irq_event_t)
     - in
     - one-cycle event pulses into IRQ_STATUS
   * - err_event_i (alc_err_event_t)
     - in
     - error record events for the first-error capture
   * - cwerr_clear_o
     - out
     - software cleared the completion-write error, retry the record
   * - core_busy_i[NUM_CORES]
     - in
     - a core holds at least one job or has one on its way (section 4)
   * - ring_reads_pending_i[4]
     - in
     - the ring has descriptor reads outstanding (STATUS.READS_PENDING)
   * - ring_clear_o[4], cring_clear_o
     - out
     - an accepted SIZE write, which sets the ring's indices to 0
   * - dispatch_hold_o
     - out
     - CTRL.DISPATCH_HOLD

A completion-write error reaches alc_csr as an err_event_i with valid low,
carrying the slot and tag, in the same cycle as irq_event_i.cwrite_err. The
fields of err_event_i are defined only in a cycle with valid or with
irq_event_i.cwrite_err, and they can be unknown after reset.

alc_jobq takes a reference in the same cycle it sees the profile enabled,
before it reads any table word, and drops it after its last table read,
when the profile's words have been copied into the job's own context (or the
descriptor is rejected). The patterns of the job's mask are read twice, the
second time to count the values before phase N mod PERIOD for the stream
lengths of validation.
A take and a disable in the same cycle leave the profile disabled with the
reference held. alc_jobq holds at most one reference at any time, because it
validates one descriptor at a time and drops the reference before the next
take. alc_csr therefore keeps the referenced profile rather than a count per
profile, and REFS reads 0 or 1.

The stream lengths and the end-address check are placed in
alc_jobq_valid_ends, beside the remainders and the gcd of alc_jobq_valid.
It divides N by the mask period one quotient bit per cycle, counts the
transmitted values of both pattern reads, and then forms the values and
LLR bits of every stream by shift and add. Once the last address beat is
in, the used streams are checked one per cycle, and the verdict of
alc_jobq_valid waits for the last of them. The links are given in the
table below.

.. list-table:: alc_jobq_valid towards alc_jobq_valid_ends
   :header-rows: 1

   * - signal
     - dir at ends
     - meaning
   * - take_i
     - in
     - a descriptor is taken, and the check restarts
   * - period_take_i, pattern_take_i, head_take_i, head_pass_i
     - in
     - the mask period word, a pattern word of the first or the second read returns, the second read is under way
   * - word_i[32]
     - in
     - the returned profile word
   * - read_done_i, addrs_done_i
     - in
     - the last table word and the last address beat are in
   * - n_couples_i, period_i, llr_width_i, replicas_i, reenc_mode_i
     - in
     - job fields from the validation context
   * - base_i[6], top_i[6]
     - in
     - start beat of each stream inside its block of the largest stream size, and whether that block is the last below 2^ADDR_WIDTH, llr_addr first
   * - done_o, bad_o
     - out
     - every used stream is checked, and one of them ends past 2^ADDR_WIDTH

4. alc_shared and alc_slice
===========================

alc_jobq dispatches jobs and collects records through alc_shared, which
registers every line on its way to or from a slice. The ports of alc_slice
towards alc_shared, besides the memory client ports of section 2, are listed
below.

.. list-table:: alc_slice towards alc_shared
   :header-rows: 1

   * - signal
     - dir at slice
     - meaning
   * - disp_valid_i
     - in
     - one job in each cycle in which it is high, only while disp_ready_o is high
   * - disp_ready_o
     - out
     - the core has a FREE half for the next job, held until a job arrives
   * - disp_ctx_i (alc_job_ctx_t)
     - in
     - the job's context, taken into the dispatch register with disp_valid_i
   * - idle_o
     - out
     - both halves FREE and no job on its way into the core
   * - busy_o
     - out
     - any half not FREE, or a job on its way into the core
   * - rec_valid_o, rec_ready_i, rec_o (alc_record_t)
     - out, in, out
     - completion record out of the record buffer of the slice
   * - abort_ring_i[4]
     - in
     - abort every job of that ring, level until the ring's abort is done
   * - wdog_limit_i[32]
     - in
     - watchdog limit, 0 disables

The dispatch port is not a valid/ready handshake. disp_ready_o comes from a
flop and is a promise. Once high, it stays high until a job arrives, and it
falls in the next cycle. A job may be sent in any cycle in which
disp_ready_o is high, and each cycle with disp_valid_i sends one job. A
sender may therefore act on a copy of disp_ready_o taken some cycles
earlier, provided that it has sent the slice no job in or after the cycle
of the copy. The slice takes disp_ctx_i into its dispatch register in the
cycle of disp_valid_i, and alc_core takes the job from that register in the
next cycle. disp_ready_o is low in the two cycles after a job arrives and
can rise in the third, when the other half of the core is FREE. The
assertion a_slice_disp_promised checks the rule at the slice, and the
dispatch checks of alc_shared_disp (below) check it where the jobs leave
alc_shared.

alc_jobq picks a core from disp_ready_o and idle_o registered once more in
alc_shared_disp, so the copy it acts on is two cycles old when the job
arrives. alc_shared_disp sends the job that alc_jobq picked in cycle t from
its own flops in cycle t + 1, and alc_core takes it in cycle t + 2.
alc_shared_disp holds the core back from the pick in cycles t + 1 and
t + 2, and from cycle t + 3 the copy has fallen. A half that becomes FREE
in cycle t takes its next job in cycle t + 4 at the earliest.

The ports of alc_shared_disp are listed below. Its ports towards the slices
carry the names of the alc_shared ports they are connected to, with no
logic between, so the checks at these ports see what the slices see.

.. list-table:: alc_shared_disp ports
   :header-rows: 1

   * - signal
     - dir
     - meaning
   * - jobq_valid_i[NUM_CORES], jobq_ctx_i (alc_job_ctx_t)
     - in
     - the pick of alc_jobq and the job's context
   * - jobq_ready_o[NUM_CORES]
     - out
     - disp_ready_i registered once, low while a job is on its way to the core
   * - jobq_idle_o[NUM_CORES]
     - out
     - idle_i registered once, low while a job is on its way to the core
   * - core_busy_o[NUM_CORES]
     - out
     - busy_i registered once, high while a job is on its way to the core, to alc_csr
   * - abort_ring_i[4]
     - in
     - ring aborts of alc_jobq
   * - disp_valid_o[NUM_CORES], disp_ctx_o (alc_job_ctx_t)
     - out
     - the pick and context registered once, to the slices
   * - disp_ready_i[NUM_CORES], idle_i[NUM_CORES], busy_i[NUM_CORES]
     - in
     - disp_ready_o, idle_o and busy_o of the slices
   * - abort_ring_o[4]
     - out
     - abort_ring_i registered once, to the slices

The assertions below check the dispatch port of every core at
alc_shared_disp. A send is a cycle with disp_valid_o high for that core.
The pending flag of a core is set by a send and cleared once disp_ready_i
of that core has been seen low. It is kept for the checks alone and is not
synthesized.

.. list-table:: Dispatch checks of alc_shared_disp
   :header-rows: 1

   * - assertion
     - fails when
   * - a_shared_disp_onehot
     - more than one core is sent a job in one cycle
   * - a_shared_disp_port_ready
     - a job is sent to a core whose disp_ready_i is low in that cycle
   * - a_shared_disp_pending
     - a job is sent to a core whose pending flag is set
   * - a_shared_disp_back_to_back
     - a job is sent to a core that was sent one in the cycle before

idle_o and busy_o show the core one cycle late and count a job on its way
into the core as held. alc_csr receives busy_o registered once more and set
for the two cycles after alc_jobq picked the core, so CORE_BUSY of a core is
set from the cycle after the pick and clears two cycles after the busy line
of alc_core falls.

A record is handed over when it enters the record buffer of the slice. The
hand-over ends the job's watchdog count and frees its half through
drain_done. The buffers in alc_slice and alc_shared hold two records each,
so up to four finished records of a core can wait between alc_out and
alc_jobq_cmpl, while the core's halves take new jobs. alc_jobq counts a job
from the cycle validation takes its descriptor until its record is written,
and it sizes its counters for (2 + 4) NUM_CORES + 8 such jobs. These are
two halves and four buffered records per core and a margin of eight for the
jobs inside alc_jobq. The assertion a_jobq_in_flight_bound checks the bound
in simulation.

Every line between alc_jobq, alc_csr or alc_dma and the units of a slice
crosses the registers given below. The cycles run from the sending unit to
the receiving unit when nothing waits.

.. list-table:: Registers between alc_shared and alc_slice
   :header-rows: 1

   * - lines
     - in alc_shared
     - in alc_slice
     - cycles
   * - disp_valid, disp_ctx
     - flop
     - dispatch register
     - 2, from the pick of alc_jobq to the take of alc_core
   * - disp_ready, idle, busy
     - flop
     - flop
     - 2, from alc_core to alc_jobq and alc_csr
   * - abort_ring
     - flop
     - flop
     - 2, from alc_jobq to the abort checks of the halves
   * - wdog_limit
     - none, WDOG_LIMIT register of alc_csr
     - flop
     - 1
   * - records
     - alc_skid
     - alc_skid
     - 2, from the hand-over to the offer at alc_jobq_cmpl
   * - read and write requests, read and write beats
     - alc_skid
     - alc_skid
     - 2
   * - write responses
     - flop
     - flop
     - 2, from alc_dma to alc_out

The address fields of disp_ctx_i carry bits 4 to ADDR_WIDTH - 1 of the
descriptor's addresses, and their other bits are zero. disp_ctx_i is defined
only in a cycle with disp_valid_i, and it can be unknown after reset.
Validation rejects every job that uses an address outside that range.

alc_core stores the context of a half without the address bits below bit 4
and without the bits of n_couples, P0 and Q0 to Q3 that MAX_COUPLES leaves
unused (10 and 9 bits are kept at 512 couples). Validation keeps those bits
zero, and assertions at the dispatch port check it.

5. alc_core
===========

Each context port of alc_core has its own packed type in alc_pkg, which
holds only the fields that the units on that port read. The tag is present
on all three. The table below lists the types and their fields.

.. list-table:: Context fields per port
   :header-rows: 1

   * - port
     - type
     - fields besides the tag
   * - load_ctx_o
     - alc_load_ctx_t
     - n_couples, llr_width, lsb_scale, replicas, llr_addr, mask
   * - dec_ctx_o
     - alc_dec_ctx_t
     - n_couples, iterations, es_mode, code, perm, scale, crc
   * - drain_ctx_o
     - alc_drain_ctx_t
     - ring, slot, n_couples, reenc_mode, dec_addr, code_addr, code as alc_enc_code_t (taps, period, swap_en), perm, mask, circ_row, crc

dec_ctx_o and drain_ctx_o come straight from registers of their own, which
are loaded with the half that the decode or drain pointer will select in
the next cycle, including a context dispatched into that half in the same
cycle. The permutation start values of alc_core_fetch and alc_enc would
otherwise run through the pointer's select and miss the clock. Assertions
check that both registers equal the views of the selected half while that
half is not FREE.

5.1 Loading (towards alc_derm)
------------------------------

The load port is listed below.

.. list-table:: alc_core load port
   :header-rows: 1

   * - signal
     - dir at core
     - meaning
   * - load_valid_o, load_ready_i, load_ctx_o
     - out, in, out
     - a half entered LOADING. The context is held from the handshake until load_done_i, and alc_derm reads the job fields from it without a copy.
   * - load_we_i, load_addr_i (alc_index_t)
     - in
     - write couples k and k + 1 of the LOADING half, k even
   * - load_sys_i[2] (alc_sys_word_t), load_par2_i[2] (alc_par2_word_t)
     - in
     - A, B, Y1, W1 of natural couples k and k + 1 (element 0 for k) and Y2, W2 of interleaved couples k and k + 1
   * - load_done_i, load_status_i (alc_status_e)
     - in
     - all couples written (OK), or LLR_READ_ERR, or ABORTED

Each input RAM word of a half holds the couple pair 2r and 2r + 1, so
alc_derm writes two couples per cycle. A read of the step fetch or of the
drain takes one couple, and the low bit of its address, kept in a flop of
the half, picks the couple out of the word. When N is odd the last write
carries couple N - 1 and a zero couple N, which is never read.

5.2 Half state and abort
------------------------

The state and abort ports are listed below.

.. list-table:: alc_core state and abort ports
   :header-rows: 1

   * - signal
     - dir at core
     - meaning
   * - abort_i[2]
     - in
     - abort the job of half A or B, from flops in alc_slice
   * - half_state_o[2] (alc_half_state_e)
     - out
     - state of each half
   * - load_ptr_o, dec_ptr_o, drain_ptr_o
     - out
     - the half that loads next, decodes next and drains next

An aborted half follows its state. A LOADING half ends when alc_derm reports
ABORTED. A READY half becomes DECODED with status ABORTED in its decode turn.
A DECODING half cancels the SISO, the fetch and the CRC pass and becomes
DECODED with status ABORTED. The SISO flush and a permutation start-up in
progress still read the half's context for a few cycles, so the decode
pointer stays on the half until both have ended, and the half takes no new
job before then even when it has already been drained. DECODED and DRAINING
halves are left to alc_enc and alc_out, which stop at their next couple,
wait for every write response and hand over a record with ABORTED or
TIMEOUT. The other half is never disturbed. An aborted job reports zero
half-iterations.

5.3 Decision writes (towards alc_enc_acc)
-----------------------------------------

The decision-write port is listed below.

.. list-table:: alc_core decision-write port
   :header-rows: 1

   * - signal
     - dir at core
     - meaning
   * - hi_start_o, hi_dec2_o
     - out
     - a half-iteration starts, and its decoder
   * - hi_end_o, hi_last_o
     - out
     - a half-iteration has written everything; it was the job's last
   * - dw_valid_o, dw_bits_o[2]
     - out
     - a decision write, couple {A, B} in natural orientation
   * - dw_swap_o, dw_nat_res_o[3], dw_ord_res_o[3]
     - out
     - swap(j), k mod p, and (decoder 2) j mod p
   * - dec_ctx_o (alc_dec_ctx_t)
     - out
     - context of the DECODING half

A half-iteration cancelled by a CRC pass sends hi_start_o, then hi_end_o with
hi_last_o and no decision write, and the previous half-iteration's result
stands. In CRC mode the last half-iteration raises hi_end_o and hi_last_o
before the CRC verdict. An aborted job sends no hi_end_o.

5.4 Draining (towards alc_enc and alc_out)
------------------------------------------

The drain port is listed below.

.. list-table:: alc_core drain port
   :header-rows: 1

   * - signal
     - dir at core
     - meaning
   * - drain_valid_o, drain_ready_i
     - out, in
     - the oldest DECODED half is offered; taking it makes it DRAINING
   * - drain_ctx_o (alc_drain_ctx_t)
     - out
     - its context, held from the handshake until drain_done_i
   * - drain_status_o (alc_status_e), drain_half_iters_o[6], drain_last_dec2_o
     - out
     - OK, NOT_CONVERGED, LLR_READ_ERR or ABORTED; half-iterations run; last one was decoder 2. The status and count are held like the context.
   * - drain_rd_i, drain_nat_addr_i, drain_int_addr_i
     - in
     - read couple k and couple pi(j) of the DRAINING half
   * - drain_nat_dec_o[2], drain_int_dec_o[2], drain_sys_o, drain_par2_o
     - out
     - two cycles after drain_rd_i: decisions at both addresses, input words at k
   * - drain_done_i
     - in
     - the record has been handed over; the half becomes FREE

5.5 Monitor outputs
-------------------

alc_core drives these for the testbench's bound monitor. Nothing in the
design reads them. The monitor outputs are listed below.

.. list-table:: alc_core monitor outputs
   :header-rows: 1

   * - signal
     - meaning
   * - mon_ext_we_o, mon_ext_addr_o, mon_ext_data_o[24]
     - an extrinsic RAM write, address and word as written
   * - mon_dec_we_o, mon_dec_addr_o, mon_dec_bits_o[2]
     - a decision write at natural address
   * - mon_half_iter_o[6], mon_tag_o[32]
     - half-iteration (from 1) and descriptor tag of those writes

6. alc_siso and alc_core
========================

The ports of alc_siso are listed below.

.. list-table:: alc_siso ports
   :header-rows: 1

   * - signal
     - dir at siso
     - meaning
   * - hi_start_i, hi_cfg_i (alc_hi_cfg_t)
     - in
     - start a half-iteration
   * - hi_done_o
     - out
     - its last result has been emitted
   * - hi_hold_i
     - in
     - hold the first backward step and the last forward step, so nothing is written
   * - hi_cancel_i
     - in
     - drop the half-iteration at once, with no further output or hi_done_o
   * - idle_o
     - out
     - nothing is in flight, after a cancel has been flushed
   * - in_valid_i, in_ready_o
     - in, out
     - step input handshake
   * - in_step_i (alc_step_in_t), in_meta_i (alc_step_meta_t)
     - in
     - step inputs in the decoder's orientation, and where its results go
   * - out_valid_o, out_ready_i, out_o (alc_step_out_t)
     - out, in, out
     - one result per step of the main pass

For each half-iteration alc_core feeds, in order, the ``Lp`` forward
prologue steps (first half-iteration of the decoder only, positions
``(m - Lp) mod N``) and then the ``N`` main-pass steps. alc_siso keeps the
boundary RAM and the forward carry register per decoder across the
half-iterations of one job, and treats them as zero where ``first`` is set.
The backward carry of a decoder is the boundary word of its window 0, which
is read back from the RAM when a later half-iteration starts. Results of a
window come out in descending position order, windows in ascending order.
The first half-iteration of decoder 1 carries LA = LB = LC = 0.

At hi_start_i alc_siso registers the branch table of the job's taps
(alc_trellis_t). For each of the 32 transitions, indexed by source state,
input B and the first bit of the next state, it holds the input A and the
parity bits Y and W. The three alc_acs and alc_ext select their branch terms
through this table and do not read the taps. Each alc_acs forms the 16
distinct branch metrics of a step once. The two transitions that leave a
state with the same input B always differ in A, for any feedback taps, so
each such pair selects one metric out of four with A = 0 and one out of four
with A = 1. The A of the ``t = 0`` entry decides which of the two goes to
``t = 0``. The backward instance passes its couple and parity terms on to
alc_ext.

The backward acquisition reads its positions ``(Lp - 1 - m) mod N`` from a
64-entry head buffer, which the forward prologue and the main pass both
fill, and it starts as soon as either has delivered position
``(Lp - 1) mod N``.

The output FIFO holds 11 results, which covers the credit loop from the
backward issue to the FIFO read when out_ready_i stays high.

alc_siso is laid out as a block, so its ports are timed at its boundary.
in_step_i and in_meta_i are registered before the forward recursion takes
them. hi_cfg_i passes through the set-up arithmetic (12-bit subtractions
and comparisons) before its registers.
in_ready_o follows hi_hold_i and hi_cancel_i, and out_valid_o follows
hi_cancel_i, without a register, because a hold or cancel must stop the
step handshakes in the cycle it is asserted. These two outputs have their
own output delay in the constraints. hi_hold_i comes from a flop of the
CRC pass in alc_core_crc and starts the cycle after the pass learns that the
last decision has been written, when alc_siso has already emitted every
result, so no path crosses the block boundary twice.

With inputs and outputs never stalled, a half-iteration takes at most
``N + W + 24`` cycles from hi_start_o to hi_end_o of alc_core, and the first
half-iteration of each decoder at most ``N + W + Lp + 24``. test-core
checks this bound at ``N`` = 48, 64 and 752 with ``W`` = 32 and
``Lp`` = 64.

6.1 Decision copies and CRC pass
--------------------------------

Each half keeps two copies of its decisions, and every decision write goes
to both through the bit mask. The copies are listed below.

.. list-table:: alc_core decision copies
   :header-rows: 1

   * - copy
     - row
     - read by
   * - 0 (u_nat_dec_ram)
     - 8 couples, 16 bits
     - the change check of each write (the stable rule) and the natural drain stream
   * - 1 (u_int_dec_ram)
     - 16 couples, 32 bits
     - the CRC pass while the half decodes, the interleaved drain stream while it drains

Couple ``b`` of a row sits at bits ``2b`` (A) and ``2b + 1`` (B), which is
the CRC order. In a CRC mode alc_core_crc runs one pass per half-iteration
over copy 1, one row per cycle, with a 32-bit register and a table of eight
entries built when the job starts. The change check never uses copy 1, so
the pass and the decision writes do not share a port.

The pass of half-iteration ``h`` is armed at its hi_start_o and begins when
the pass of ``h - 1`` has ended. Decoder 1 writes its windows in ascending
order, so a row below the last complete window is final and the pass
follows the writes. Decoder 2 writes in interleaved order, so its pass reads
every row after the last write. One cycle before hi_end_o of ``h`` the pass
is told that every decision has landed, reads its remaining rows and gives
its result at least five cycles later. Meanwhile half-iteration ``h + 1``
starts, with hi_hold_i set from the cycle after that notice to the cycle of
the result. On a pass, ``h + 1`` is cancelled in that cycle and has written
nothing. After the last half-iteration the same result ends the CRC check.

Because alc_siso issues its first backward step about ``W + 6`` cycles after
hi_start_i, the hold costs alc_siso a cycle only when the pass is longer
than that. The bound on the cycles added to half-iteration ``h + 1``,
against the same job with early stop off, is listed below.

.. list-table:: CRC hold bound
   :header-rows: 1

   * - half-iteration ``h`` checked
     - cycles added to ``h + 1``
   * - decoder 1 (odd ``h``)
     - 0
   * - decoder 2 (even ``h``)
     - ``max(0, ceil(N/16) - W)``

test-core (test crc) checks this bound on every half-iteration at ``N`` =
752 with six iterations and at ``N`` = MAX_COUPLES with three, both with
``W = 32`` and a CRC that never passes.

7. alc_enc, alc_enc_acc and alc_out
===================================

alc_enc_acc keeps one pass-1 result per half. It writes the entry of the
DECODING half (dec_ptr_o) at the job's last hi_end_o and offers the entry of
the draining half (drain_ptr_o) on its lookup ports. alc_enc reads the entry
when it takes a half from the drain port, which releases it. A half is
decoded again only after its drain, so an entry is never overwritten while
it is live. alc_enc then streams couples to alc_out on three valid/ready
links, listed below.

.. list-table:: alc_enc towards alc_out
   :header-rows: 1

   * - link
     - signals
     - meaning
   * - job
     - job_valid, job_ready, job_status, job_half_iters, job_write
     - one per drained half, before its couples
   * - couple
     - cpl_valid, cpl_ready, cpl_dec[2], cpl_code[6], cpl_code_en[6], cpl_last
     - decision and re-encoded bits of couple k, and which code bits are emitted
   * - summary
     - sum_valid, sum_ready, sum_end_err, sum_chan_errors
     - end-state check and channel error count, after the last couple

alc_enc and alc_out read their job fields from drain_ctx while the half is
DRAINING, without a copy. alc_out forms each burst address from the output
address on drain_ctx and the beats already requested, and it loads the CRC
configuration in the cycle alc_enc takes the half (drain_valid and
drain_ready both high). alc_out is idle in that cycle, and the job link
carries no context. Because the record frees the half, alc_enc holds its
summary until the set-up of its alc_perm, at most 12 cycles after the take
or after the start of pass 2, has ended. Only a job that is aborted or not
decoded can reach its summary that early.

alc_out raises drain_done once the record has been handed over, to both
alc_core and alc_enc.

8. alc_perm
===========

The ports of alc_perm are listed below.

.. list-table:: alc_perm ports
   :header-rows: 1

   * - signal
     - dir
     - meaning
   * - start_i, start_pos_i, cfg_i (alc_perm_cfg_t), n_i, swap_en_i, period_i
     - in
     - load the generator at position ``start_pos_i``
   * - step_i
     - in
     - advance one position, wrapping from N-1 to 0
   * - valid_o
     - out
     - outputs are valid (after the start-up reduction)
   * - pos_o, addr_o, swap_o
     - out
     - j, pi(j), swap(j)
   * - pos_res_o, addr_res_o
     - out
     - j mod p and pi(j) mod p

It keeps ``b = P0 j mod N`` with one conditional subtract per step and adds
the Q term with a second, so the loop has two 11-bit adds and no multiplier.
Its start value for an arbitrary position is formed by a shift-and-subtract
reduction before valid_o rises.

9. alc_derm
===========

alc_derm holds no logic of its own. It connects the four units listed below,
each of which reads its job fields straight from load_ctx_i while alc_core
holds the context.

.. list-table:: alc_derm units
   :header-rows: 1

   * - unit
     - contents
   * - alc_derm_ctrl
     - the job state machine, the set-up of the stream length (N / period, values per stream, beats, saturation limit) with one shared restoring divider, the read requests with at most four bursts in flight, and the completion status
   * - alc_derm_unpack
     - the two-beat ring buffer, the extraction of one row of six values of 4 to 8 bits per cycle, and the pass counters over chunks and replicas
   * - alc_derm_sum
     - the chunk accumulator RAM that sums the replicas, the LSB scale with rounding and saturation, and the row FIFO with its credits
   * - alc_derm_depuncture
     - the value window, the mask phase counters and the couple pair writes towards alc_core

The units exchange the signals in the table below. A job ends once
alc_derm_ctrl has no request or burst outstanding and no couple write is on
the load port, and either every couple has been written or, after a halt,
alc_derm_sum reports that every row in flight is gone.

.. list-table:: alc_derm internal links
   :header-rows: 1

   * - signal
     - from, to
     - meaning
   * - scan_o, start_o, run_o
     - ctrl, the other units
     - the set-up scans the mask, the job starts streaming, the job streams
   * - halt_o
     - ctrl, the other units
     - a read error or an abort was seen. Outstanding bursts drain and their data are dropped.
   * - values_o, beats_o, chunk_beats_o, limit_o
     - ctrl, unpack and sum
     - values and beats per replica stream, beats per chunk, largest magnitude that the scale does not saturate
   * - need_o, phase_o
     - depuncture, ctrl
     - values transmitted at the mask phase, and the phase, which the set-up scan steps through
   * - extract_o, pass_first_o, pass_final_o, pass_row_o, row_values_o
     - unpack, sum
     - one row of the chunk, from the first or the last replica pass
   * - credit_o
     - sum, unpack
     - rows the FIFO can still take. A row of the last pass is extracted only with a credit.
   * - row_valid_o, row_o, row_pop_i
     - sum, depuncture
     - scaled rows out of the FIFO
   * - couples_done_o, load_we_o, drained_o
     - depuncture and sum, ctrl
     - every couple has been written, a pair write is on the load port, the accumulator, scale and FIFO hold no row and every credit is back

alc_derm_depuncture writes the couples in pairs, one pair per cycle once its
value window holds the values that the mask phases of both couples transmit.
The window holds three rows of six values and takes a row whenever at most
twelve remain, so it can always grow to the need of the next pair. One row
enters per cycle, which keeps two couples per cycle going whenever a pair
needs six values or fewer, as at rates 4/5 and 6/7, and limits lower rates to
the row rate, where the longer stream arrives later anyway.

On a short stream loading still ends after the last beat, because
alc_derm_ctrl sends a read only while fewer than four bursts are taken in
part or not at all, so the reads follow the loading. At N = 752, rate 6/7
and 4-bit values behind a 200-cycle memory, the last of five bursts is
requested once the first chunk has been taken. The first extrinsic write of
the job then comes 216 cycles after the last beat, against 167 with 6-bit
values, whose longer stream ends with the loading (make perf-top, tests
perf_latency_r67_w4 and perf_latency_r67). tb_derm checks the same stream against a bound of 64
cycles from the last beat to load_done_o, with the beats of a burst two
cycles apart, and it takes 19 (make test-slice, case rate67_tail).
