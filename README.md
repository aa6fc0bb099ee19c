# Allalin-CTC

Allalin-CTC is a sixteen-core duo-binary circular turbo decoder subsystem with
a re-encoder on its output. It decodes bursts of 48 to 2,048 couples at any
rate from 1/3 upward set by puncturing masks, runs 1 to 16 iterations of
max-log-MAP decoding with windowed backward recursion, and writes the
decisions, the re-encoded codeword and a completion record for every job.
All logic runs on one 533 MHz clock. Software reaches it through an AXI4-Lite
register port, and it reads descriptors and LLRs and writes its results
through an AXI4 128-bit manager.

```
             AXI4-Lite                                AXI4 128-bit
                 |                                         ^
            +----v----+   rings, profiles   +----------+   |
  irq_o <---| alc_csr |-------------------->| alc_jobq |---+
            +---------+                     +----+-----+   |
                                      dispatch  |  ^ records
                         +----------------------+  |       |
                         v                         |       |
   +---------------------------------------------------+   |
   | alc_slice x NUM_CORES                             |   |
   |  alc_derm --> alc_core (halves A/B) --> alc_enc   |   |
   |   LLR in      alc_siso: 3 x alc_acs,   alc_out -->+---+
   |               alc_ext, window RAMs    CRC, record |  alc_dma
   +---------------------------------------------------+
```

## Features

- Eight software-loaded code profiles: feedback, Y and W taps, trellis period,
  ARP permutation with couple swap, six puncture masks of period up to 32,
  circulation table, sixteen-entry scaling table, window of 32 or 64 couples,
  prologue of 0 to 64 couples, CRC of up to 32 bits.
- Four descriptor rings and one completion ring, descriptor validation with
  the ARP bijection and circulation checks, dispatch to an idle core first.
- LLR input of 4 to 8 bits with a programmable LSB scale, depuncturing and up
  to four replicas summed at full precision.
- Bit-true decoding against the C model in `dv/model`, prologue and metric
  carry-over between iterations, 11-bit modulo state metrics.
- Early stop on stable decisions or on the CRC, with the next half-iteration
  cancelled on a CRC pass.
- Tail-biting re-encoder with punctured or mother-rate output and a channel
  error count.
- AXI4 manager with 16 reads and 8 writes outstanding, a read reorder buffer
  and burst-granted writes.

The specification is in `doc/interface.rst` (ports, registers, descriptor,
record, outcomes), `doc/decoder.rst` (arithmetic and schedule) and
`doc/units.rst` (unit interfaces). `sw/alc_regs.h` is the register header.

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, gcc and
Python 3 with NumPy. The test command is

```
make lint test elab formal coverage mutants
```

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full, layout and small builds |
| `make test` | every self-checking unit and top-level test, then one summary line |
| `make elab` | Yosys elaboration of every build, no latch, loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs at small sizes, each property replayed as SVA in Verilator |
| `make coverage` | line and branch coverage of the unit and top-level tests, and the test plan's cover points |
| `make mutants` | the enabled rows of `dv/mutants/mutants.tsv`, deliberate one-line faults applied to copies |
| `make test-top-full` | the 16-core, 2,048-couple top-level test |
| `make perf-top` | throughput and latency at the 16-core build |
| `make accuracy-probe` | early accuracy probe through the C model |
| `make synth`, `make pnr` | synthesis of the full build, layout of the two-core build |
| `make pnr-synth` | the flow's synthesis of the two-core build, for cell counts |

The builds are listed in `rtl/alc_full.f` (16 cores, 2,048 couples),
`rtl/alc_layout.f` (2 cores, 512 couples) and `rtl/alc_small.f` (4 cores,
512 couples).

## Results

The figures below were measured on the design as committed. Each names the
make target that measured it.

| figure | result | target | measured by |
| --- | --- | --- | --- |
| throughput, N = 752, rate 1/3, 8 iterations, 200-cycle memory latency, 16 cores | 989.6 Mbit/s | 850 Mbit/s | `make perf-top` |
| latency, N = 752, rate 1/3, 6 iterations, last LLR beat to record | 10,800 cycles | 11,500 cycles | `make perf-top` |
| same at rate 4/5 and 6/7, 6-bit LLRs | 10,887 and 10,858 cycles | 11,500 cycles | `make perf-top` |
| same at rate 1/3 with W = 64 | 11,184 cycles | 11,500 cycles | `make perf-top` |
| cycles per half-iteration, N = 752, W = 32, Lp = 64 | 865 first, 801 later | 872, 808 | `make test-core` |
| cycles per half-iteration, N = 48 and 64, W = 32, Lp = 64 | 161 and 179 first, 97 and 113 later | 168 and 184 first, 104 and 120 later | `make test-core` |
| accuracy gap to float max-log-MAP at FER 1e-2, 6-bit, W = 32, rates 4/5 and 6/7 | 0.13 and 0.12 dB | 0.15 dB | `make accuracy` |
| same, 6-bit, W = 64 | 0.09 and 0.06 dB | 0.15 dB | `make accuracy` |
| same, 4-bit, W = 32 | 0.16 and 0.15 dB | 0.30 dB | `make accuracy` |
| same, 4-bit, W = 64 | 0.11 and 0.11 dB | 0.30 dB | `make accuracy` |
| AXI read rate, 200-cycle latency, 16 bursts outstanding | 1.0 beat per clock | 1.0 | `make test-dma` |
| AXI read rate of one client alone, 200-cycle latency | 1.0 beat per clock | 1.0 | `make test-dma` |
| standard cells, two-core 512-couple layout build | 284,967 | about 60,000 | `make pnr-synth` |
| standard cells of the shared units at two cores: alc_jobq, alc_csr, alc_dma and the alc_top glue | 33,447 (18,713, 6,337, 8,370 and 27) | at most 25,000 | `make pnr-synth` |
| line and branch coverage, merged unit and top-level tests | 99.5% lines, 99.2% branches, 22 of 22 cover points | 90% | `make coverage` |
| proofs: FIFO order, arbiter progress, core half ownership | proved by induction (abc pdr) | | `make formal` |
| proofs: alc_dma delivery, order and limits, with 2 reads, 2 read slots per client and 2 writes | bounded at depth 12 (read, 16-beat bursts) and 13 (read with 1 and 2 beats, and write), both limits reached by step 6 | | `make formal` |
| proof: each passed descriptor gets exactly one record (alc_jobq) | bounded, depth 22 | | `make formal` |
| proof: job bound, dispatch to record, abstracted single core | 40 cycles, proved (abc pdr) | | `make formal` |
| mutants killed | 29 of 30, one waived as equivalent | 30, at most two waived | `make mutants` |

The accuracy study counts at least 100 frame errors at each point. Its
6-bit W = 32 result at rate 4/5 passes by about one standard deviation of
the estimate. The LSBs used are 0.25 (6-bit, rate 4/5), 0.375 (6-bit, rate
6/7), 1.0 and 1.25 (4-bit), in natural-log LLR units.

## Known issues

| item | reason |
| --- | --- |
| layout build over its cell budget | 284,967 cells against about 60,000, mostly the SISO (55,524 per slice) and the core control with its CRC pass; `make pnr` has not been run |
| shared units over their cell budget | 33,447 cells against 25,000. The job queue keeps two whole job contexts of 839 bits in flops (the job in validation and the one waiting for a core, which a lower ring can overtake), and alc_dma alone has 8,370 cells |
| setup timing not met | the first estimate on the `make pnr-synth` netlist by `syn/report_timing.tcl` (no wires, ideal clock) shows -391.6 ps at the slow corner, all in the CRC early-stop pass (alc_core_crc into alc_crc); then -106 ps into the decision RAM banks |
| `make synth` not yet run from `rtl/alc_full.f` | the same script on an equivalent file list gave 1,275,524 generic gates and 4,997,376 memory bits in 52 minutes |
| DMA proofs bounded only | the alc_dma proofs of `make formal` are bounded (depths 12 and 13) with the limits reduced to 2 reads, 2 read slots per client and 2 writes. The 16-read and 8-write limits are reached only in their Verilator replays, which check the same properties as concurrent assertions, and in `make test-dma`. k-induction fails without further invariants, and abc pdr had not converged on the write proof after three minutes |
| watchdog pauses not tested directly | the pause states are asserted in alc_slice, but no test holds a job in them; a LOADING job waiting for the loader is counted |
| replica throughput not measured | no test runs the throughput point with several replicas |
| random profiles use feedback taps 101 and 110 only | other tap sets give no valid circulation row for the random N drawn |
| WRITE_ERR record words 2 and 3 | the testbench does not check them |
| coverage counts procedural code only | Verilator puts no point on continuous assigns, toggle coverage is not measured, and the cover points are log matches and line counts rather than SVA covers |
| job-queue proofs partial | Exactly-once completion is bounded at depth 22 (two cores, two rings), where a trace holds one or two records, too few to fill the four-entry completion ring. A deeper bound does not finish in CI time, because the first record is written at step 17 and each step beyond 17 takes about a minute even with one core and one ring. A two-entry completion ring, which fills and wraps, is checked only in the Verilator replay of `make formal`. The job cycle bound (40 cycles from dispatch to record write) is proved only with fetch and validation abstracted, one core, one ring and every wait at most one cycle, and the two-core bound was undecided. |
| mutant row 17 waived without a proof | it is equivalent by reasoning (alc_derm rewrites the quotient before reading it), but eqy or mcy has not proved it |
| CI time | the full test command takes about 45 minutes on 8 cores, over the half-hour aim, mostly in `make mutants` |
