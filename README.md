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

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
gcc, ccache and Python 3 with NumPy. The synthesis and layout targets also
need the OpenROAD flow with the ASAP7 platform in `$FLOW_HOME`, OpenSTA and
Icarus Verilog. The test command, which CI runs through `.ci/run`, is

```
make lint test elab formal coverage mutants
```

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full, layout and small builds |
| `make test` | every self-checking unit and top-level test, the 16-core test and the throughput and latency runs, then one summary line |
| `make elab` | Yosys elaboration of every build, no latch, loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs at small sizes, each property replayed as SVA in Verilator |
| `make coverage` | line and branch coverage of the unit and top-level tests, and the test plan's cover groups |
| `make mutants` | the enabled rows of `dv/mutants/mutants.tsv`, deliberate one-line faults applied to copies |
| `make test-top-full`, `make perf-top` | the 16-core top-level test, and throughput and latency at the 16-core build (both part of `make test`) |
| `make mutants-equiv` | the equivalence proof of the waived mutant row (eqy and sby), outside CI |
| `make accuracy`, `make accuracy-probe` | the accuracy study and its early probe through the C model, outside CI |
| `make pnr-synth`, `make pnr-synth-slice` | the flow's synthesis of the two-core layout build, or of one slice, with cells per unit against the budgets |
| `make timing-layout`, `make timing-slice` | OpenSTA at the slow corner on those netlists, no wires, ideal clock |
| `make synth` | the 16-core build, the slice synthesized once and the top read with it as a black box, cells, macros and timing |
| `make pnr`, `make pnr-check` | layout of the two-core build with the slice hardened as a block, and the check of its reports |
| `make gl-reset`, `make gl-top` | the two-core netlist in Icarus from X through reset, and in Verilator under one top-level test |

The builds are listed in `rtl/alc_full.f` (16 cores, 2,048 couples),
`rtl/alc_layout.f` (2 cores, 512 couples) and `rtl/alc_small.f` (4 cores,
512 couples). The layout config is `syn/config.mk`, the slice block config
`syn/alc_slice/config.mk` and the 16-core configs are in `syn/full`, all
with `syn/constraint.sdc`.

## Results

The figures below were measured on the design as committed. Each names the
make target that measured it. Cell counts are from the flow's hierarchical
synthesis to ASAP7 cells, before placement. Timing is estimated on that
netlist after OpenROAD's repair_design has resized its drivers, with no
wires and an ideal clock, and the figure as synthesized is given beside it.

| figure | result | target | measured by |
| --- | --- | --- | --- |
| throughput, N = 752, rate 1/3, 8 iterations, 200-cycle memory latency, 16 cores | 989.6 Mbit/s | 850 Mbit/s | `make perf-top` |
| same with two and four replicas | 989.6 and 594.8 Mbit/s | none | `make perf-top` |
| latency, N = 752, rate 1/3, 6 iterations, last LLR beat to record | 10,799 cycles | 11,500 cycles | `make perf-top` |
| same at rate 4/5 and 6/7, 6-bit LLRs | 10,886 and 10,851 cycles | 11,500 cycles | `make perf-top` |
| same at rate 1/3 with W = 64 | 11,183 cycles | 11,500 cycles | `make perf-top` |
| cycles per half-iteration, N = 752, W = 32, Lp = 64 | 865 first, 801 later | 872, 808 | `make test-core` |
| cycles per half-iteration, N = 48 and 64, W = 32, Lp = 64 | 161 and 179 first, 97 and 113 later | 168 and 184 first, 104 and 120 later | `make test-core` |
| accuracy gap to float max-log-MAP at FER 1e-2, 6-bit, W = 32, rates 4/5 and 6/7 | 0.13 and 0.12 dB | 0.15 dB | `make accuracy` |
| same, 6-bit, W = 64 | 0.09 and 0.06 dB | 0.15 dB | `make accuracy` |
| same, 4-bit, W = 32 | 0.16 and 0.15 dB | 0.30 dB | `make accuracy` |
| same, 4-bit, W = 64 | 0.11 and 0.11 dB | 0.30 dB | `make accuracy` |
| AXI read rate, 200-cycle latency, 16 bursts outstanding, and one client alone | 1.0 beat per clock | 1.0 | `make test-dma` |
| cells of one alc_slice, 512 couples | 82,892 (mean of two) | at most 60,000 | `make pnr-synth` |
| cells of the shared units at two cores: alc_jobq, alc_dma, alc_csr and the top glue | 35,211 (18,481, 10,366, 6,337 and 27) | at most 25,000 | `make pnr-synth` |
| cells and macros, two-core 512-couple layout build | 200,995 cells, 83 macros | | `make pnr-synth` |
| worst setup slack, two-core build, slow corner, no wires, after repair_design | +138.1 ps, no endpoint failing (-938.0 ps as synthesized) | 0 | `make timing-layout` |
| same, one slice at 512 couples | +186.4 ps (-938.0 ps as synthesized) | 0 | `make timing-slice` |
| cells and macros, 16-core 2,048-couple build | 1,413,556 cells (83,375 per slice, 79,556 shared), 659 macros | | `make synth` |
| worst setup slack, 16-core build, slow corner, no wires, after repair_design | -204.1 ps, 188 endpoints failing, all in alc_dma_rd (-3,490.9 ps as synthesized) | 0 | `make synth` |
| gate-level reset from X, two-core netlist, Icarus | every control output known after reset | | `make gl-reset` |
| line and branch coverage, merged unit and top-level tests | 99.4% lines, 99.0% branches, 24 of 24 cover points (75 of 75 cover group bins) | 90% | `make coverage` |
| proofs: FIFO order, arbiter progress, core half ownership | proved by induction (abc pdr) | | `make formal` |
| proofs: alc_dma delivery, order and limits, with 2 reads, 2 read slots per client and 2 writes | bounded at depth 12 (read, 16-beat bursts) and 13 (read with 1 and 2 beats, and write), both limits reached by step 6 | | `make formal` |
| proof: each passed descriptor gets exactly one record (alc_jobq) | bounded, depth 22 | | `make formal` |
| proof: job bound, dispatch to record, abstracted single core | 40 cycles, proved (abc pdr) | | `make formal` |
| mutants killed | 29 of 30, row 17 waived and proved equivalent (eqy and sby) | 30, at most two waived | `make mutants`, `make mutants-equiv` |

The accuracy study counts at least 100 frame errors at each point. Its
6-bit W = 32 result at rate 4/5 passes by about one standard deviation of
the estimate. The LSBs used are 0.25 (6-bit, rate 4/5), 0.375 (6-bit, rate
6/7), 1.0 and 1.25 (4-bit), in natural-log LLR units.

## Known issues

Each item below is a missed target, an unfinished check or a weakness that
is known. None of them corrupts data or hangs the block in the tests run.

| item | reason |
| --- | --- |
| slice over its cell budget | 82,892 cells per slice at 512 couples against 60,000 (`make pnr-synth`), after two rounds of cuts from 125,901. The rest is mainly the three alc_acs (7,473 each: the recursion loop, 16 distinct branch sums, their selects and 320 metric flops), alc_ext (10,213), alc_core_ctrl (10,044: two stored job contexts and three context ports that still carry the whole context type with unread fields at zero) and alc_derm (9,927). Narrowing the context ports to per-port types is the next lever |
| shared units over their cell budget | 35,211 cells at two cores against 25,000 (`make pnr-synth`). alc_jobq keeps two job contexts of 839 bits in flops, and alc_dma grew to 10,366 cells when one read client was given a beat per clock. Moving the held contexts to the register-file macros cuts cells but adds about 19 macros and more area |
| layout not run | `make pnr` is set up with the slice hardened as a block but has not been run, because one slice is above the 60,000 cells that fit the memory of a layout run here. Only the floorplan of an earlier, larger slice was tried (`make pnr-slice-floorplan`) |
| 16-core setup timing not met | after repair_design the 16-core netlist misses by 204.1 ps at the slow corner (`make synth`), in 188 endpoints of alc_dma_rd with 17 clients: from a loader's pass_beats_q through the 17-way fetch arbiter into pipe_slot_q (42 levels), fetch_ptr_q (about -140 ps) and the reorder buffer macro inputs (-125.1 ps). The same unit has +241.1 ps at two cores. The estimate has no wires and an ideal clock |
| gate-level top-level test not run | `make gl-top` was stopped after 72 minutes of Verilator elaboration of an earlier 300,000-cell netlist and has not been tried on the present one, so no netlist has passed a scoreboard test |
| `make synth` time | the 16-core synthesis took 18 minutes beside a CI run and 46 minutes on a heavily loaded machine, against an aim of 30 minutes |
| DMA proofs bounded only | the alc_dma proofs of `make formal` are bounded (depths 12 and 13) with the limits reduced to 2 reads, 2 read slots per client and 2 writes. The 16-read and 8-write limits are reached in the Verilator replays, which check the same properties as concurrent assertions, and in `make test-dma`. k-induction fails without further invariants, and abc pdr had not converged on the write proof after three minutes |
| job-queue proofs partial | Exactly-once completion is bounded at depth 22 (two cores, two rings), where a trace holds one or two records, too few to fill the four-entry completion ring. A deeper bound does not finish in CI time, because the first record is written at step 17 and each step beyond takes about a minute. A two-entry completion ring, which fills and wraps, is checked only in the Verilator replay. The job cycle bound (40 cycles) is proved only with fetch and validation abstracted, one core, one ring and every wait at most one cycle |
| two stalled read clients | two read clients that each hold 16 bursts with rd_ready_o low take every reorder slot and stall the others. The block's own clients keep at most four bursts in flight, and no test covers the case |
| CRC early-stop hold above the planned figure | at N = 2,036 and W = 32 the hold costs 218 cycles against the planned N/8 - (W + D) = 198.5, because backward issue stops for the whole hold. It stays within ceil(N/8) - W, which `make test-core` checks |
| four replicas below the port rate | with four replicas the read port carries 0.83 beats per clock (bursts average 11.4 beats, 15.7 outstanding), so throughput falls to 594.8 Mbit/s |
| coverage gaps | Verilator puts no point on continuous assigns, and toggle coverage is not measured. A cover group sampled on the rising clock edge did not count a one-cycle pulse register set on the edge before, so the pulse-driven groups sample on the falling edge. cg_reset and cg_abort still sample pulses on the rising edge and are hit today, but single-cycle events there can be under-counted |
| data registers without enables | the branch and pipeline data registers of alc_acs and alc_ext load every cycle to save cells, which costs dynamic power while no step is valid |
| hold not reported | the timing targets report setup only. An intermediate slice netlist showed -12.3 ps hold at the fast corner with an ideal clock, which has not been analysed |
| CI time | `.ci/run` took 2,976 s (about 50 minutes) on a fresh clone, on 8 cores shared with other work (load average 7 to 27): lint 46 s, test 1,345 s, elab 117 s, formal 672 s, coverage 192 s, mutants 604 s, against the half-hour aim. make formal failed in that run, because the dma_rd_short and dma_rd_long bounded proofs reached their 400 s limit under the load. An earlier run on the scripts before the parallel test slots took 1,948 s, under a load that was not recorded. doc/verification.rst section 7 gives the times of each target |
