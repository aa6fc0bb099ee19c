=======================================
Allalin-CTC interface specification
=======================================

1. Design
=========

Allalin-CTC decodes duo-binary circular turbo codes on NUM_CORES identical
decoder cores. Software describes each burst in a 64-byte descriptor placed
in one of four descriptor rings in memory. The block fetches descriptors,
validates them against one of eight code profiles held in its registers,
dispatches each valid job to a core, reads the job's LLRs, decodes, writes the
decisions and optionally the re-encoded codeword, and writes a 16-byte
completion record into the completion ring. Every value that a core computes
is defined in the decoder specification (decoder.rst).

All logic runs on one clock and one reset. Memory is reached through one
AXI4 manager port and registers through one AXI4-Lite subordinate port.

2. Parameters
=============

The build parameters of alc_top are listed below.

.. list-table:: Build parameters
   :header-rows: 1

   * - parameter
     - range
     - default
     - meaning
   * - NUM_CORES
     - 1 to 16
     - 16
     - decoder cores
   * - MAX_COUPLES
     - 512 to 2048
     - 2048
     - largest N a core accepts, sizes the core RAMs
   * - ADDR_WIDTH
     - 32 to 48
     - 40
     - AXI4 address width

3. Ports
========

Every port of alc_top is registered. Each channel of both bus ports crosses
a two-entry buffer, which drives its outputs at the port from flops and
takes one transfer per clock, and irq_o is driven by a flop. A transfer
taken at either side of a buffer in cycle t is presented at the other side
from cycle t + 1, so the stage adds one cycle to every request on its way
in and one to every response and interrupt on its way out, and leaves the
throughput unchanged. The cycles that this specification gives at the ports
include the stage.

3.1 Clock, reset and interrupt
------------------------------

The clock, reset and interrupt ports are listed below.

.. list-table:: Clock, reset and interrupt
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - clk_i
     - in
     - 1
     - clock, 533 MHz
   * - rst_ni
     - in
     - 1
     - asynchronous reset, active low, released through a two-stage synchronizer
   * - irq_o
     - out
     - 1
     - level interrupt, high in every cycle that follows one with an enabled IRQ_STATUS bit set

3.2 AXI4-Lite subordinate
-------------------------

The register port has 32-bit data and a 16-bit byte address. AWPROT and ARPROT
are ignored, and address bits 1:0 are ignored. WSTRB selects the bytes
written. The write address and write data may arrive in either order. The
signals of the port are listed below.

.. list-table:: AXI4-Lite subordinate
   :header-rows: 1

   * - port
     - dir
     - width
   * - s_axil_awvalid_i, s_axil_awready_o
     - in, out
     - 1, 1
   * - s_axil_awaddr_i, s_axil_awprot_i
     - in
     - 16, 3
   * - s_axil_wvalid_i, s_axil_wready_o
     - in, out
     - 1, 1
   * - s_axil_wdata_i, s_axil_wstrb_i
     - in
     - 32, 4
   * - s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o
     - out, in, out
     - 1, 1, 2
   * - s_axil_arvalid_i, s_axil_arready_o
     - in, out
     - 1, 1
   * - s_axil_araddr_i, s_axil_arprot_i
     - in
     - 16, 3
   * - s_axil_rvalid_o, s_axil_rready_i
     - out, in
     - 1, 1
   * - s_axil_rdata_o, s_axil_rresp_o
     - out
     - 32, 2

A response is OKAY or SLVERR. SLVERR is returned for an unmapped address, a
write to a read-only register, and the refused writes named in section 5.

3.3 AXI4 manager
----------------

The memory port has 128-bit data and a 5-bit ID. The ID is the client that
issued the burst: 0 for the job queue (descriptors and records) and ``1 + c``
for core ``c`` (LLR reads and output writes). Every burst is INCR with
16-byte beats (AxSIZE = 4), 1 to 16 beats long, and never crosses a 4 KB
boundary. AxCACHE is 4'b0011 and AxPROT is 3'b000. Every write strobe is set.
At most 16 read bursts and 8 write bursts are outstanding. RREADY and BREADY
stay high out of reset. The signals of the port are listed below.

.. list-table:: AXI4 manager
   :header-rows: 1

   * - port
     - dir
     - width
   * - m_axi_awvalid_o, m_axi_awready_i
     - out, in
     - 1, 1
   * - m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o
     - out
     - 5, ADDR_WIDTH, 8
   * - m_axi_awsize_o, m_axi_awburst_o, m_axi_awcache_o, m_axi_awprot_o
     - out
     - 3, 2, 4, 3
   * - m_axi_wvalid_o, m_axi_wready_i
     - out, in
     - 1, 1
   * - m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o
     - out
     - 128, 16, 1
   * - m_axi_bvalid_i, m_axi_bready_o
     - in, out
     - 1, 1
   * - m_axi_bid_i, m_axi_bresp_i
     - in
     - 5, 2
   * - m_axi_arvalid_o, m_axi_arready_i
     - out, in
     - 1, 1
   * - m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o
     - out
     - 5, ADDR_WIDTH, 8
   * - m_axi_arsize_o, m_axi_arburst_o, m_axi_arcache_o, m_axi_arprot_o
     - out
     - 3, 2, 4, 3
   * - m_axi_rvalid_i, m_axi_rready_o
     - in, out
     - 1, 1
   * - m_axi_rid_i, m_axi_rdata_i, m_axi_rresp_i, m_axi_rlast_i
     - in
     - 5, 128, 2, 1

Read data of different IDs may return in any order. Any response other than
OKAY is an error for the transfer that carries it.

4. Reset
========

The block has one clock domain and one reset, so no part of it is reset
alone. Asserting rst_ni resets every register to the value in section 5,
disables every ring and profile, and abandons every job without a record.
The profile tables are RAM and keep no defined value through reset, so
software writes every table word of a profile before enabling it.

Every ready and valid output of both bus ports and irq_o is low while
rst_ni is low. The reset is released through a two-stage synchronizer, and
the port registers of section 3 are reset behind it, so the ready outputs
rise at the third rising clock edge after rst_ni rises. A request presented
in the first cycle after rst_ni rises is held by the requester and accepted
then. The AXI4 subordinate must be reset together with the block, because
transfers in flight are abandoned.

5. Registers
============

5.1 Map
-------

The register map below gives byte offsets on the AXI4-Lite port. Unlisted
offsets return SLVERR.

.. list-table:: Register map
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
   * - 0x0000
     - ID
     - RO
     - 0x414C4331
   * - 0x0004
     - CONFIG
     - RO
     - build
   * - 0x0008
     - CTRL
     - RW
     - 0
   * - 0x000C
     - STATUS
     - RO
     - 0
   * - 0x0010
     - IRQ_ENABLE
     - RW
     - 0
   * - 0x0014
     - IRQ_STATUS
     - W1C
     - 0
   * - 0x0018
     - ERR_STATUS
     - W1C
     - 0
   * - 0x001C
     - ERR_INFO
     - RO
     - 0
   * - 0x0020
     - ERR_TAG
     - RO
     - 0
   * - 0x0024
     - WDOG_LIMIT
     - RW
     - 0
   * - 0x0028
     - CWERR_SLOT
     - RO, bit 31 W1C
     - 0
   * - 0x002C
     - CWERR_TAG
     - RO
     - 0
   * - 0x0030
     - CORE_BUSY
     - RO
     - 0
   * - 0x0100 + 0x20 r
     - descriptor ring r (r = 0 to 3), section 5.3
     -
     -
   * - 0x0180
     - completion ring, section 5.4
     -
     -
   * - 0x1000 + 0x200 p
     - profile p (p = 0 to 7), section 5.5
     -
     -

Bits that section 5 does not name are reserved. They read as zero and ignore
writes, except in the profile table words (section 5.5). Those are RAM words
that return all 32 bits as last written, and the block ignores their reserved
bits, which software writes as zero. Writes are acted on one at a time,
each only after the response of the write before it has been taken at the
port, and an accepted write takes effect in the cycle before the one in
which its BVALID rises.

5.2 Global registers
--------------------

The fields of the global registers are as follows.

.. list-table:: Global register fields
   :header-rows: 1

   * - register
     - bits
     - field
     - meaning
   * - CONFIG
     - 7:0
     - NUM_CORES
     - build parameter
   * - CONFIG
     - 19:8
     - MAX_COUPLES
     - build parameter
   * - CONFIG
     - 27:20
     - ADDR_WIDTH
     - build parameter
   * - CTRL
     - 0
     - DISPATCH_HOLD
     - while set, validated jobs wait and no job is dispatched
   * - STATUS
     - 0
     - RINGS_ACTIVE
     - some descriptor ring is enabled and not halted
   * - STATUS
     - 1
     - CORES_BUSY
     - some core holds a job
   * - STATUS
     - 2
     - CWERR
     - a completion-record write error is pending
   * - IRQ_ENABLE, IRQ_STATUS
     - 0
     - RECORD
     - a completion record was written and the producer index advanced
   * - IRQ_ENABLE, IRQ_STATUS
     - 1
     - JOB_ERR
     - a record with a status of 0x10 or above was written
   * - IRQ_ENABLE, IRQ_STATUS
     - 2
     - RING_HALT
     - a descriptor read error halted a ring
   * - IRQ_ENABLE, IRQ_STATUS
     - 3
     - CWRITE_ERR
     - a completion-record write failed
   * - IRQ_ENABLE, IRQ_STATUS
     - 7:4
     - ABORT_DONE
     - the abort of ring 0 to 3 has finished
   * - ERR_STATUS
     - 0
     - VALID
     - an error record was captured, and writing 1 clears VALID and OVERFLOW
   * - ERR_STATUS
     - 1
     - OVERFLOW
     - another error record was written while VALID was set
   * - ERR_STATUS
     - 15:8
     - CODE
     - status of the captured record
   * - ERR_INFO
     - 15:0
     - SLOT
     - descriptor slot of the captured record
   * - ERR_INFO
     - 17:16
     - RING
     - ring of the captured record
   * - ERR_TAG
     - 31:0
     - TAG
     - tag of the captured record
   * - WDOG_LIMIT
     - 31:0
     - LIMIT
     - watchdog limit in cycles, 0 disables the watchdog
   * - CWERR_SLOT
     - 15:0
     - SLOT
     - completion-ring slot whose write failed
   * - CWERR_SLOT
     - 31
     - PENDING
     - set on the failure, and writing 1 clears it and retries the record
   * - CWERR_TAG
     - 31:0
     - TAG
     - tag of the record whose write failed
   * - CORE_BUSY
     - 15:0
     - BUSY
     - bit c is set while core c holds a job

The first error capture takes the first record with a status of 0x10 or
above. NOT_CONVERGED is not an error. Only ERR_STATUS.VALID acts on a write.
Writes to OVERFLOW and CODE have no effect, and CODE, ERR_INFO and ERR_TAG
keep the captured record after VALID is cleared until the next capture.

A record is captured when its write succeeds, in the cycle in which RECORD
and JOB_ERR are set. A record whose write fails sets CWRITE_ERR, CWERR_SLOT
and CWERR_TAG at the failing response and is captured only by the retry that
succeeds, so ERR_TAG always names a record that software can read from the
completion ring. A retry that fails again captures nothing.

A write to CWERR_SLOT returns OKAY. It clears PENDING and retries the record
only when PENDING is set and the write carries a 1 in bit 31 with WSTRB[3]
set. Any other write to CWERR_SLOT has no effect.

irq_o is registered from IRQ_STATUS and IRQ_ENABLE and follows them one
cycle later, so a write to either register changes irq_o in the cycle in
which its BVALID rises. An event sets its IRQ_STATUS bit in the cycle given
below, counted from cycle t of the event, and irq_o rises one cycle later
when the bit is enabled. A write response on the AXI4 manager port is taken
in the cycle in which BVALID and BREADY are both high at the port.

.. list-table:: Interrupt latency
   :header-rows: 1

   * - bit
     - event in cycle t
     - IRQ_STATUS set in cycle
     - irq_o high from cycle
   * - RECORD, JOB_ERR
     - the write response of a record is taken with BRESP OKAY
     - t + 4
     - t + 5
   * - CWRITE_ERR
     - the write response of a record is taken with another BRESP
     - t + 4
     - t + 5
   * - ABORT_DONE
     - the write response of the last record of the aborting ring is taken, and no descriptor read of the ring is outstanding
     - t + 5
     - t + 6
   * - ABORT_DONE
     - the last beat of the last outstanding descriptor read of the aborting ring is taken, and the write response of every record of the ring has been taken by cycle t
     - t + 8
     - t + 9
   * - ABORT_DONE
     - BVALID rises for the CTRL write that requests the abort, and the ring has no descriptor read outstanding and no passed descriptor without a written record
     - t + 1
     - t + 2
   * - RING_HALT
     - STATUS.HALTED of the ring is set
     - t + 1
     - t + 2

The completion ring's PROD advances in cycle t + 3 of a RECORD event. The
error capture, CWERR_SLOT and, for ABORT_DONE, the ring's CTRL change in the
same cycle as IRQ_STATUS.

5.3 Descriptor rings
--------------------

Each descriptor ring has the registers below, at the ring's base offset.

.. list-table:: Descriptor ring registers
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - bits and meaning
   * - 0x00
     - BASE_LO
     - RW
     - 0
     - 31:6 base address bits 31:6, bits 5:0 read as zero
   * - 0x04
     - BASE_HI
     - RW
     - 0
     - 15:0 base address bits 47:32, and software writes the bits at or above ADDR_WIDTH as zero
   * - 0x08
     - SIZE
     - RW
     - 0
     - 3:0 log2 of the number of entries, 1 to 15
   * - 0x0C
     - PROD
     - RW
     - 0
     - 15:0 producer index (doorbell)
   * - 0x10
     - CONS
     - RO
     - 0
     - 15:0 consumer index
   * - 0x14
     - CTRL
     - RW
     - 0
     - 0 ENABLE, 1 ABORT (write 1 to request, reads 1 until done)
   * - 0x18
     - STATUS
     - RO
     - 0
     - 0 ACTIVE, 1 HALTED, 2 ABORT_BUSY, 3 READS_PENDING

Descriptor ``i`` of a ring is at ``BASE + 64 i``. Software writes descriptors,
then writes PROD with the index after the last one. The ring is empty when
CONS equals PROD, and software keeps at most ``2^SIZE - 1`` descriptors in
it. Indices count modulo ``2^SIZE``. PROD holds bits 15:0 as written, also
at ``2^SIZE`` or above, and the block uses it modulo ``2^SIZE``. CONS always
reads below ``2^SIZE``.

Writing BASE_LO, BASE_HI or SIZE while the ring is enabled or has descriptor
reads outstanding returns SLVERR and changes nothing. An accepted write to
SIZE, whatever its strobes, sets PROD and CONS to 0. A ring with SIZE 0
fetches nothing. Every write to CTRL with WSTRB[0] set sets ENABLE from bit 0
and requests an abort if bit 1 is 1, so an abort of a running ring is
requested by writing 0x3. A write to CTRL with WSTRB[0] clear changes nothing.

A ring is active (STATUS.ACTIVE) while it is enabled, not halted, not
aborting and SIZE is not 0, and an active ring fetches the descriptors from
CONS up to PROD. The data of a descriptor returns when the job queue takes
its last beat, which can be well after the port took that beat, because the
read data of all clients passes through one reorder buffer. CONS advances
past a descriptor when its data returns, in ring order, and every descriptor
that CONS passes gets exactly one completion record. Disabling a ring stops
further fetches and clears HALTED. A read requested before the ring was
disabled, halted or set aborting can still reach the port after that.
Descriptor data that returns after the ring was disabled, halted or set
aborting is dropped, does not advance CONS and gets no record, also when its
read failed.

STATUS.READS_PENDING is set while a descriptor read of the ring is
outstanding, from the cycle the read is requested inside the block to the
cycle the job queue takes its last beat. It therefore stays set while the
request waits for the read port and while the data waits in the reorder
buffer.

Ring 0 has the highest priority. Fetch serves the lowest-numbered ring with
work. Validation takes the fetched descriptor of the lowest-numbered ring,
oldest first within a ring, and dispatch sends a waiting validated job of a
lower-numbered ring first. Once the last beat of a descriptor has been read,
at most two jobs of higher-numbered rings are dispatched before it, both
fetched before it. Records of one ring may therefore complete out of ring
order.

A job is dispatched to a core with a free half, to an idle core (both
halves free) first and to the lowest-numbered core among equals. The pick
sees each core as it stood two cycles earlier, so a core whose last busy
half becomes free in cycle t counts as idle from cycle t + 2, and a job
picked before then can go to the free half of a busy core. A core that has
just been sent a job is not picked again in the next two cycles.

At most two validated jobs wait for dispatch. While two wait, because
DISPATCH_HOLD is set or no core has a free half, validation takes no further
descriptor, and the fetched descriptors behind them stay unvalidated.

5.4 Completion ring
-------------------

The completion ring has the registers below, at offset 0x0180.

.. list-table:: Completion ring registers
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - bits and meaning
   * - 0x00
     - BASE_LO
     - RW
     - 0
     - 31:4 base address bits 31:4, bits 3:0 read as zero
   * - 0x04
     - BASE_HI
     - RW
     - 0
     - 15:0 base address bits 47:32, and software writes the bits at or above ADDR_WIDTH as zero
   * - 0x08
     - SIZE
     - RW
     - 0
     - 3:0 log2 of the number of entries, 1 to 15
   * - 0x0C
     - PROD
     - RO
     - 0
     - 15:0 producer index
   * - 0x10
     - CONS
     - RW
     - 0
     - 15:0 consumer index, written by software after reading records
   * - 0x14
     - CTRL
     - RW
     - 0
     - 0 ENABLE
   * - 0x18
     - STATUS
     - RO
     - 0x1
     - 0 FULL (reads 1 while SIZE is 0), 1 WRITING

Record ``i`` is at ``BASE + 16 i``. The ring is full when PROD + 1 equals
CONS modulo ``2^SIZE``. CONS holds bits 15:0 as written and is used modulo
``2^SIZE``, and PROD always reads below ``2^SIZE``. Records are written only
while the ring is enabled and not full, and otherwise wait in order. The
block writes the record at PROD, waits for its write response, then advances
PROD and sets IRQ_STATUS.RECORD. A record write is started only while the
ring is enabled, and once started it runs to its write response even if
ENABLE is cleared meanwhile. STATUS.WRITING reads 1 from the cycle the
block starts the record write, which can be before its AW reaches the port,
to the cycle the job queue takes its write response. Writing BASE_LO,
BASE_HI or SIZE while the ring is enabled or STATUS.WRITING is 1 returns
SLVERR and changes nothing, because the record in flight would otherwise
land in the old ring and advance PROD in the new one. An accepted write to
SIZE, whatever its strobes, sets PROD and CONS to 0.

5.5 Profiles
------------

A profile holds one code. Its registers, listed below, sit at
``0x1000 + 0x200 p``.

.. list-table:: Profile registers
   :header-rows: 1

   * - offset
     - name
     - reset
     - bits and meaning
   * - 0x000
     - CTRL
     - 0
     - 0 ENABLE (RW at any time)
   * - 0x004
     - STATUS
     - 0
     - RO: 0 ENABLED, 1 LOCKED (enabled or referenced), 15:8 REFS (references held)
   * - 0x008
     - CODE
     - none
     - 2:0 FB_TAPS, 7:4 Y_TAPS, 11:8 W_TAPS, 14:12 PERIOD, 16 SWAP_EN, 17 WINDOW64, 30:24 PROLOGUE
   * - 0x00C
     - P0
     - none
     - 10:0
   * - 0x010 + 4 r
     - Q0 to Q3
     - none
     - 10:0
   * - 0x020
     - CRC_POLY
     - none
     - 31:0
   * - 0x024
     - CRC_INIT
     - none
     - 31:0
   * - 0x028
     - CRC_LEN
     - none
     - 5:0, 0 disables the CRC
   * - 0x030
     - CIRC_VALID
     - none
     - 6:0, bit r marks row r valid
   * - 0x040 + 4 r
     - CIRC_ROW0 to CIRC_ROW6
     - none
     - entry s (0 to 7) in bits 3s+2:3s
   * - 0x060 + 4 i
     - SCALE0 to SCALE3
     - none
     - entry 4i + e (0 to 15) in bits 8e+4:8e, in 1/16 steps
   * - 0x080 + 0x20 m
     - MASK m PERIOD (m = 0 to 5)
     - none
     - 5:0, 1 to 32
   * - 0x084 + 0x20 m + 4 s
     - MASK m PATTERN s (s = 0 to 5: A, B, Y1, W1, Y2, W2)
     - none
     - bit f set transmits stream s at phase f, and bits at or above PERIOD are ignored

The taps, period, window and prologue fields have the meaning given in the
decoder specification. WINDOW64 selects W = 64 (else 32). SCALE entry ``i``
scales both half-iterations of iteration ``i``.

The listed offsets from 0x008 to 0x13C hold the tables, which have no reset
value (section 4), and reads of them are allowed at any time. A write to a
table word while the profile is LOCKED returns SLVERR and changes nothing.
CTRL.ENABLE may be written at any time. Clearing it makes every later
validation reject the profile with PROFILE_DISABLED, and the tables unlock
once REFS reaches zero. Offsets inside the block that are not listed return
SLVERR.

REFS counts the descriptors whose validation has taken the profile and is
copying its tables into the job. The reference is released after the last
table read of the validation, when the copy is complete. The verdict can
follow some cycles later, and the job then waits for dispatch. Jobs that
wait for dispatch or run in a core therefore hold no reference, and a table
write after the release does not change them.

6. Descriptor
=============

A descriptor is 64 bytes, 64-byte aligned, as sixteen little-endian 32-bit
words. Its words and fields are listed below.

.. list-table:: Descriptor
   :header-rows: 1

   * - word
     - bits
     - field
     - meaning
   * - 0
     - 11:0
     - N
     - couples, 48 to MAX_COUPLES
   * - 0
     - 14:12
     - PROFILE
     - code profile 0 to 7
   * - 0
     - 18:16
     - MASK
     - puncture mask of the profile, 0 to 5
   * - 0
     - 24:20
     - ITERATIONS
     - 1 to 16
   * - 0
     - 26:25
     - ES_MODE
     - early stop: 0 off, 1 stable, 2 CRC, 3 either
   * - 1
     - 3:0
     - LLR_WIDTH
     - bits per received value, 4 to 8
   * - 1
     - 9:4
     - LSB_SCALE
     - 0 to 63, in 1/8 steps
   * - 1
     - 12:10
     - REPLICAS
     - 1 to 4
   * - 1
     - 14:13
     - REENC_MODE
     - 0 off, 1 mother rate, 2 punctured with the job's mask
   * - 2
     - 31:0
     - TAG
     - returned in the record
   * - 4 + 2 r, 5 + 2 r
     - 63:0
     - LLR_ADDR r
     - replica r stream address (r = 0 to 3), 16-byte aligned
   * - 12, 13
     - 63:0
     - DEC_ADDR
     - decision output address, 16-byte aligned
   * - 14, 15
     - 63:0
     - CODE_ADDR
     - re-encoded output address, 16-byte aligned

Bits not listed are reserved, ignored by the block, and written as zero by
software. Addresses of replicas beyond REPLICAS, and CODE_ADDR when
REENC_MODE is 0, are ignored.

7. Data layouts
===============

7.1 LLR stream
--------------

Each replica is one bit stream, packed densely from the least significant bit
of the byte at LLR_ADDR. For couple ``k = 0 .. N-1`` in order it holds the
transmitted values among ``A_k, B_k, Y1_k, W1_k, Y2_k, W2_k``, in that order,
each LLR_WIDTH bits, two's complement, positive favouring bit 0. Y2 and W2 of
couple ``k`` belong to interleaved couple ``k``. Stream ``s`` of couple ``k``
is transmitted when bit ``k mod PERIOD`` of the job's mask PATTERN ``s`` is
set. The stream occupies ``ceil(T * LLR_WIDTH / 128)`` beats, where ``T`` is
the number of transmitted values, and the block reads exactly those beats.
A mask that transmits no value of a job (``T`` = 0) gives streams of zero
beats. The block then reads nothing, writes no re-encoded output in
REENC_MODE 2, and decodes the job with every channel value zero.
All replicas of a job have the same layout. The conversion to internal
channel values is given in the decoder specification.

7.2 Decision output
-------------------

The decisions are a bit stream at DEC_ADDR with ``A_k`` at bit ``2k`` and
``B_k`` at bit ``2k + 1``. The block writes ``ceil(2N / 128)`` whole beats,
with zero bits after the last couple.

7.3 Re-encoded output
---------------------

With REENC_MODE 1 the stream at CODE_ADDR holds six bits per couple, in the
order ``A_k, B_k, Y1_k, W1_k, Y2_k, W2_k``. With REENC_MODE 2 it holds only
the positions that the job's mask transmits, in the same order, which is the
layout of the LLR stream with one bit per value. The block writes whole beats
with zero bits after the last value.

8. Completion record
====================

A record is 16 bytes, four little-endian 32-bit words. Its fields are listed
below.

.. list-table:: Completion record
   :header-rows: 1

   * - word
     - bits
     - field
     - meaning
   * - 0
     - 31:0
     - TAG
     - descriptor tag (zero for DESC_READ_ERR)
   * - 1
     - 7:0
     - STATUS
     - section 9
   * - 1
     - 9:8
     - RING
     - descriptor ring
   * - 1
     - 31:16
     - SLOT
     - descriptor index in its ring
   * - 2
     - 5:0
     - HALF_ITERS
     - half-iterations run
   * - 2
     - 8
     - CRC_PASS
     - the CRC of the final decisions passed
   * - 2
     - 9
     - ENC_END_ERR
     - a re-encoder did not end in its circulation state
   * - 2
     - 10
     - CRC_CHECKED
     - the profile's CRC length is not zero
   * - 2
     - 31:16
     - CHAN_ERRORS
     - re-encoded positions that differ from the received signs
   * - 3
     - 31:0
     - CRC_VALUE
     - final CRC register

Bits not listed are zero. Fields that a job did not reach are zero. A
rejected, aborted or timed-out job and one with a read error have zero in
words 2 and 3.

A job that ends with WRITE_ERR has been decoded in full, and a failed output
write does not stop its other writes. Its words 2 and 3 hold the values that
the job would have reported without the error, which are HALF_ITERS and the
CRC fields of its final decisions, and ENC_END_ERR and CHAN_ERRORS over every
couple.

9. Status codes and outcomes
============================

9.1 Validation
--------------

The job queue validates each descriptor with the checks below, in this
order, and the first that fails gives the status. "Used" addresses are
LLR_ADDR 0 to REPLICAS-1, DEC_ADDR, and CODE_ADDR when REENC_MODE is not 0.

.. list-table:: Validation checks
   :header-rows: 1

   * - code
     - status
     - the descriptor is rejected when
   * - 0x10
     - BAD_LENGTH
     - N < 48 or N > MAX_COUPLES
   * - 0x11
     - PROFILE_DISABLED
     - the profile is not enabled
   * - 0x12
     - BAD_MASK
     - MASK > 5, or that mask's PERIOD is 0 or above 32
   * - 0x13
     - BAD_ITER
     - ITERATIONS is 0 or above 16
   * - 0x14
     - BAD_REPLICA
     - REPLICAS is 0 or above 4
   * - 0x15
     - BAD_LLR_FORMAT
     - LLR_WIDTH below 4 or above 8
   * - 0x16
     - BAD_MODE
     - REENC_MODE is 3, or ES_MODE is 2 or 3 with CRC_LEN 0, or CRC_LEN above 32
   * - 0x17
     - BAD_CODE
     - PERIOD is 0, or PROLOGUE above 64
   * - 0x18
     - BAD_PERMUTATION
     - P0 or a Q is N or above, or the permutation is not accepted as a bijection
   * - 0x19
     - BAD_CIRCULATION
     - CIRC_VALID bit ``N mod PERIOD`` is clear
   * - 0x1A
     - BAD_ADDRESS
     - a used address is not 16-byte aligned, or its stream does not end below ``2^ADDR_WIDTH``

The permutation is accepted as a bijection in two cases. When N is a multiple
of 4, ``gcd(P0, N/4)`` must be 1 and the four values
``(P0 r + Q[r]) mod 4`` for ``r = 0 .. 3`` must be distinct. Otherwise the
four Q values must be equal and ``gcd(P0, N)`` must be 1. Any other
permutation is rejected, even one that happens to be a bijection.

The address check covers every byte of each used stream. A stream of ``L``
beats at address ``A`` is rejected when ``A + 16 L`` is above
``2^ADDR_WIDTH``, so a stream whose last byte is at ``2^ADDR_WIDTH - 1`` is
accepted. The lengths follow the layouts of section 7 and are listed below,
where ``T`` is the number of transmitted values of a job, the sum over
couples ``k = 0 .. N-1`` and the six streams ``s`` of bit ``k mod PERIOD`` of
PATTERN ``s`` of the job's mask.

.. list-table:: Stream lengths for the address check
   :header-rows: 1

   * - stream
     - beats of 16 bytes
   * - LLR_ADDR r, for every r below REPLICAS
     - ``ceil(T * LLR_WIDTH / 128)``
   * - DEC_ADDR
     - ``ceil(2N / 128)``
   * - CODE_ADDR, REENC_MODE 1
     - ``ceil(6N / 128)``
   * - CODE_ADDR, REENC_MODE 2
     - ``ceil(T / 128)``

A stream of zero beats is checked by its start address alone, which must be
16-byte aligned and below ``2^ADDR_WIDTH``. A rejected
descriptor gets a record with its status and touches no core.

9.2 Outcomes
------------

Every status and what the block does with it is given below.

.. list-table:: Status codes
   :header-rows: 1

   * - code
     - status
     - outcome
   * - 0x00
     - OK
     - decoded and outputs written, with early stop off or met
   * - 0x01
     - NOT_CONVERGED
     - early stop enabled but not met by the last half-iteration, outputs written
   * - 0x10 to 0x1A
     - validation causes
     - record only, no core touched
   * - 0x20
     - DESC_READ_ERR
     - record for that slot with TAG zero, the ring halts (STATUS.HALTED, IRQ RING_HALT)
   * - 0x21
     - LLR_READ_ERR
     - decoding skipped, nothing written, record
   * - 0x22
     - WRITE_ERR
     - an output write failed, record after every write response has returned
   * - 0x23
     - TIMEOUT
     - the watchdog expired, the job is aborted, record
   * - 0x24
     - ABORTED
     - the job's ring was aborted, record

A completion-record write that fails sets CWERR_SLOT.PENDING with the slot and
CWERR_TAG, holds PROD, stops further record writes and sets
IRQ_STATUS.CWRITE_ERR. Writing 1 to CWERR_SLOT.PENDING retries the same
record at the same slot.

9.3 Abort and watchdog
----------------------

Writing 1 to a ring's CTRL.ABORT stops its fetches. Every descriptor of the
ring that CONS has passed and that has not been dispatched completes with
ABORTED, including one that still waits for validation (section 5.3). A
descriptor keeps its own status when validation rejected it before the abort,
or when its read failed (DESC_READ_ERR). Jobs of that ring in the cores stop
at their unit's next step boundary, let their outstanding memory transfers
finish with the data discarded, and complete with ABORTED. The other half of
each core is not disturbed. When the write response of the last record of
the ring has returned and no descriptor read of it is outstanding, the ring
is disabled, CTRL.ABORT reads 0 and IRQ_STATUS.ABORT_DONE of the ring is set.
The disable also clears HALTED. Every record of the ring is then in the
completion ring below PROD. A full or disabled completion ring or a pending
CWERR therefore delays ABORT_DONE. So does DISPATCH_HOLD, because the
ring's passed descriptors are validated and recorded in ring order behind the
jobs that wait for dispatch. A job of the aborting ring is never dispatched
after the abort. Of the two waiting jobs, the one validated first completes
with ABORTED without waiting for DISPATCH_HOLD to clear, so the abort of its
ring can finish under the hold. A newer waiting job
of the aborting ring behind an older one of another ring, and descriptors
still in validation behind two waiting jobs of other rings, complete only
after DISPATCH_HOLD is cleared and a core has taken the jobs ahead of them.
Descriptors between CONS and PROD that
were never fetched get no record, and software winds PROD back to CONS before
it enables the ring again.

The watchdog counts the cycles of a job from dispatch to the hand-over of its
record. The table below gives the states and waits in which it counts and
those in which it holds its count.

.. list-table:: Watchdog count by wait
   :header-rows: 1

   * - state of the job and what it waits for
     - counted
   * - LOADING, including the wait for the core's loader and for LLR data
     - yes
   * - READY, while the other half of its core decodes
     - no
   * - DECODING
     - yes
   * - DECODED or DRAINING, while the other half holds the core's re-encoder or output unit
     - no
   * - DRAINING, while its own outputs are re-encoded and written, up to the last write response
     - yes
   * - record waiting for completion-ring space, also behind records of other cores
     - no

When the count reaches WDOG_LIMIT the job is aborted with TIMEOUT. The status
is fixed when the record is handed over.

10. Ordering and contention
===========================

The outcomes where requests meet on one resource are listed below.

.. list-table:: Contention outcomes
   :header-rows: 1

   * - case
     - outcome
   * - profile disabled while a descriptor of it is being validated
     - the validation took a reference in the cycle it saw the profile enabled, so the tables stay locked until the job's own copy is complete and the job uses the old profile. A take and a disable in the same cycle leave the profile disabled and referenced.
   * - profile table write while LOCKED
     - SLVERR, no change
   * - doorbell (PROD write) while the ring is fetching
     - descriptors up to the new PROD are fetched after the write, in order
   * - abort while a job of the ring completes
     - a record handed over before the abort reached the job keeps its status, any other record has ABORTED, and the job gets one record either way
   * - completion ring full
     - records wait in order. Up to four finished records of each core wait between the core and the job queue, and their halves take new jobs. Later records hold their core halves with the watchdog paused.
   * - watchdog expiry in the cycle the job's ring abort reaches it
     - the record has ABORTED
   * - WDOG_LIMIT written while jobs run
     - the new limit applies to the running jobs with their counts kept, so a job whose count already reaches it is aborted with TIMEOUT, and 0 holds every count
   * - register access in the first cycle after reset
     - held off by the ready signals until the third clock edge after rst_ni rises, then accepted (section 4)
   * - IRQ_STATUS bit cleared by a write whose BVALID rises in the cycle after its event sets the bit
     - the bit stays set
   * - ERR_STATUS cleared by a write whose BVALID rises in the cycle after an error record is captured
     - the new record is captured, VALID is set and OVERFLOW is clear
   * - CWERR_SLOT retry write whose BVALID rises in the cycle after the failing response sets PENDING
     - no retry, and PENDING stays set
   * - ring CTRL write whose BVALID rises in the cycle after the abort of that ring finishes
     - the ring ends disabled with ABORT clear, whatever the write held
   * - AXI4-Lite read and write of the same register taken at the port in one cycle
     - the order is free, and the read returns the value before or after the write
   * - several cores writing records
     - records are written in the order they reach the job queue, not in descriptor order
   * - jobs whose buffers overlap in memory
     - undefined, so software keeps buffers apart
   * - a used stream that starts below ``2^ADDR_WIDTH`` and runs past it
     - the descriptor is rejected with BAD_ADDRESS and touches no core (section 9.1)

11. Throughput
==============

A core decodes one job at a time while its other half loads or drains. At
N = 752, eight iterations, W = 32 and a 64-couple prologue, a job occupies
its core for about 12,960 cycles, two first half-iterations of 866 cycles
and fourteen later ones of 802 (make test-core at 8fae931). Each replica
adds its own LLR read beats, so four 8-bit replicas at rate 1/3 need more
read bandwidth than the 128-bit port carries, and throughput then falls in
proportion to the read beats per job.

The throughput at this point was measured with 8-bit LLRs at rate 1/3, early
stop off, a 200-cycle memory latency and 16 cores, by ``make perf-top``
(tests perf_tput, perf_tput_rep2 and perf_tput_rep4), on the RTL with the
port register stage of the top. The results for one, two and four replicas
are listed below. Throughput counts the jobs completed after the first 16
records, and the read port figures run from that point to the last LLR beat.

.. list-table:: Throughput by replica count
   :header-rows: 1

   * - replicas
     - LLR read beats per job
     - throughput
     - read beats per clock
     - read bursts outstanding, mean
   * - 1
     - 282
     - 987.0 Mbit/s
     - 0.43
     - 8.3
   * - 2
     - 564
     - 988.4 Mbit/s
     - 0.74
     - 14.1
   * - 4
     - 1,128
     - 589.0 Mbit/s
     - 0.82
     - 15.5

Two replicas cost nothing, because each load still fits under the decode of
the other half. Four replicas make the read port the limit. Its bursts then
average 11.4 beats, and with 15.5 of them outstanding at a 200-cycle latency
the port carries less than one beat per clock.

The latency runs from the last LLR beat read to the completion record
write, for one job of N = 752 at six iterations on an idle core, with the
DVB-RCS profile and a 200-cycle memory latency. It must stay at or below
11,500 cycles at every rate, LLR width, window and early-stop mode. A job
that meets its early stop ends sooner, so each early-stop point is a job
that never meets its rule and runs all 12 half-iterations to NOT_CONVERGED.
In the CRC and either modes the profile has CRC_LEN 16 (POLY 0x1021, INIT
0xFFFF). The CRC points take LLRs at full scale towards bit 0, whose
all-zero decisions can never pass this CRC, and the stable and either
points take random LLRs. The port register stage adds one cycle at each
end of this span.

Every point is a test of ``make perf-top`` and is listed below, with its
measured latency. The worst is 11,310 cycles, at rate 6/7 with 4-bit LLRs,
W = 64 and an unmet CRC or either stop.

.. list-table:: Latency from the last LLR beat to the record
   :header-rows: 1

   * - test
     - rate
     - LLR width
     - W
     - early stop
     - REENC_MODE
     - latency
   * - perf_latency
     - 1/3
     - 8 bits
     - 32
     - off
     - 1
     - 10,823 cycles
   * - perf_latency_r45
     - 4/5
     - 6 bits
     - 32
     - off
     - 1
     - 10,845 cycles
   * - perf_latency_r67
     - 6/7
     - 6 bits
     - 32
     - off
     - 1
     - 10,828 cycles
   * - perf_latency_r67_w4
     - 6/7
     - 4 bits
     - 32
     - off
     - 1
     - 10,877 cycles
   * - perf_latency_w64
     - 1/3
     - 8 bits
     - 64
     - off
     - 1
     - 11,207 cycles
   * - perf_latency_4b_r45
     - 4/5
     - 4 bits
     - 64
     - off
     - 1
     - 11,261 cycles
   * - perf_latency_4b_r67
     - 6/7
     - 4 bits
     - 64
     - off
     - 1
     - 11,261 cycles
   * - perf_latency_crc_r67
     - 6/7
     - 4 bits
     - 32
     - CRC
     - 1
     - 10,981 cycles
   * - perf_latency_crc_w64
     - 1/3
     - 8 bits
     - 64
     - CRC
     - 1
     - 11,256 cycles
   * - perf_latency_worst
     - 6/7
     - 4 bits
     - 64
     - CRC
     - 1
     - 11,310 cycles
   * - perf_latency_noreenc
     - 6/7
     - 4 bits
     - 64
     - CRC
     - 0
     - 11,305 cycles
   * - perf_latency_stable
     - 6/7
     - 4 bits
     - 64
     - stable
     - 1
     - 11,261 cycles
   * - perf_latency_either
     - 6/7
     - 4 bits
     - 64
     - either
     - 1
     - 11,310 cycles
