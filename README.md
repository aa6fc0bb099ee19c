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
| `make lint` | Verible format check of the RTL, then Verilator `-Wall` and slang on the full, layout and small builds |
| `make test` | every self-checking unit and top-level test, the 16-core test and the throughput and latency runs, then one summary line |
| `make elab` | Yosys elaboration of every build, no latch, loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs at small sizes, each property replayed as SVA in Verilator |
| `make coverage` | line and branch coverage of the unit and top-level tests, and the test plan's cover groups |
| `make mutants` | the enabled rows of `dv/mutants/mutants.tsv`, deliberate one-line faults applied to copies |
| `make test-top-full`, `make perf-top` | the 16-core top-level test, and throughput and latency at the 16-core build (both part of `make test`). `TB_PLUSARGS=+READ_HOLD` adds a count of the read clients that hold data back |
| `make mutants-equiv` | the equivalence proofs of the waived mutant rows and of the replaced row 64 (eqy and sby), outside CI |
| `make formal-deep` | the exactly-once proof of alc_jobq with two rings, the covers that fill its completion ring and reach two higher-ring dispatches ahead of a watched descriptor, and the unbounded alc_dma read proofs, outside CI |
| `make accuracy`, `make accuracy-probe` | the accuracy study and its early probe through the C model, outside CI |
| `make pnr-synth`, `make pnr-synth-slice` | the flow's synthesis of the two-core layout build, or of one slice, with the cells of every unit |
| `make timing-layout`, `make timing-slice` | OpenSTA on those netlists, no wires, ideal clock: setup at the slow corner, hold at both corners |
| `make format` | Verible on every RTL file but the package, whose tables are aligned by hand |
| `make synth` | the 16-core build, the slice synthesized once and the top read with it as a black box, cells, macros and timing |
| `make pnr`, `make pnr-check` | layout of the two-core build in four levels (alc_siso block, alc_slice block, alc_shared block, top), and the check of the reports of every level |
| `make pnr-siso`, `make pnr-slice`, `make pnr-shared`, `make pnr-top` | one level of that layout, each block saved to `syn/blocks` for its parent |
| `make pnr-slice-floorplan`, `make pnr-shared-floorplan` | synthesis and floorplan of one block, to try its size and macro placement |
| `make regress` | seed sweep of the randomized top-level and unit tests, 100 seeds each, `REGRESS_JOBS` runs at once, outside CI |
| `make gl-reset`, `make gl-top` | the two-core netlist in Icarus from X through reset, and in Verilator under the top-level tests of the two and four-core builds |

The builds are listed in `rtl/alc_full.f` (16 cores, 2,048 couples),
`rtl/alc_layout.f` (2 cores, 512 couples) and `rtl/alc_small.f` (4 cores,
512 couples). The layout config is `syn/config.mk`, the block configs are
`syn/alc_slice/config.mk`, `syn/alc_slice/alc_siso/config.mk` and
`syn/alc_shared/config.mk`, and the 16-core configs are in `syn/full`, all
with the rules of `syn/constraint.sdc`. alc_shared reads those rules through
`syn/alc_shared/constraint.sdc`, which gives its ports to the top delays of
their own.

The two-core build is laid out in four levels, because one alc_slice at 512
couples holds over 80,000 cells, more than the 60,000 cells whose routing
fits the memory of one layout run here. alc_siso is laid out as a block,
alc_slice as a block that places the alc_siso block once, and alc_shared as
a block that holds alc_csr, alc_jobq, alc_dma, the reset synchronizer and the
port registers towards the slices. The top places the alc_slice block twice
and the alc_shared block once, and has no logic of its own. Each level is
synthesized on its own and keeps the same SDC rules at its ports. The ports
of a level are timed from two virtual clocks that carry a clock tree latency
set in its config, so that the logic on the far side of a port is taken to
run on the same tree. The alc_siso level has been laid out. The saved
alc_slice block was laid out from the RTL before its ports were registered,
so it no longer matches its sources, and alc_shared and the top have not
been laid out (see the known issues).

alc_shared was made a block because a tree built over the two slices with
the shared units as loose cells of the top came out with about 1.5 ns of
skew between those units and the slices (see the known issues). The top now
holds no registers, so its tree reaches only the clock pins of the three
blocks and is balanced at those pins. Every port between alc_shared and
alc_slice runs from a flop to a flop, the port delays of both blocks assume
that the registers on the two sides of a port see the same pin arrival, and
the port registers of the two blocks are taken to sit at similar latencies
inside them. The insertion delay option of OpenROAD's clock_tree_synthesis
is not used, because it brings each block pin early by the tree delay that
the block's timing model gives (its clock tree path arcs), which spans all
the registers of the block rather than its port registers, and which differs
between a slice and alc_shared. The OpenROAD of the flow applies it by
default, so `syn/config.mk` gives `-no_insertion_delay` in CTS_ARGS.

Each level has its own target, `make pnr-siso`, `make pnr-slice`,
`make pnr-shared` and `make pnr-top`, and `make pnr` runs the four in
order. A finished block is saved in `syn/blocks/BLOCK` (abstract, WC and BC
timing models, compressed GDS, its reports and the hashes of its sources),
and the run of its parent restores it from there. That run stops if any of
those sources has changed since the block was laid out. These files are
generated by the flow, and `syn/blocks/BLOCK/GENERATED` names the commit and
target that made them.

The design once carried cell budgets of 60,000 per slice and 25,000 for the
shared units, so that a flat layout of the two-core build would fit the
memory of one run. The layout in levels replaces both with one limit of
60,000 cells per layout level, which `make pnr-check` applies, and the cells
of every unit are still reported by `make pnr-synth`.

## Results

The figures below were measured on the design as committed, except where a
row says otherwise. Each names the make target that measured it. Cell counts are from the flow's hierarchical
synthesis to ASAP7 cells, before placement. Timing is estimated on that
netlist after OpenROAD's repair_design has resized its drivers, with no
wires and an ideal clock, and the figure as synthesized is given beside it.

| figure | result | target | measured by |
| --- | --- | --- | --- |
| throughput, N = 752, rate 1/3, 8 iterations, 200-cycle memory latency, 16 cores | 987.4 Mbit/s | 850 Mbit/s | `make perf-top` |
| same with two and four replicas | 988.4 and 592.6 Mbit/s | none | `make perf-top` |
| latency, N = 752, rate 1/3, 6 iterations, last LLR beat to record | 10,811 cycles | 11,500 cycles | `make perf-top` |
| same at rate 4/5 and 6/7, 6-bit LLRs | 10,898 and 10,863 cycles | 11,500 cycles | `make perf-top` |
| same at rate 1/3 with W = 64 | 11,195 cycles | 11,500 cycles | `make perf-top` |
| cycles per half-iteration, N = 752, W = 32, Lp = 64 | 866 first, 802 later | 872, 808 | `make test-core` |
| cycles per half-iteration, N = 48 and 64, W = 32, Lp = 64 | 162 and 179 first, 98 and 114 later | 168 and 184 first, 104 and 120 later | `make test-core` |
| accuracy gap to float max-log-MAP at FER 1e-2, 6-bit, W = 32, rates 4/5 and 6/7 | 0.13 and 0.12 dB | 0.15 dB | `make accuracy` |
| same, 6-bit, W = 64 | 0.09 and 0.06 dB | 0.15 dB | `make accuracy` |
| same, 4-bit, W = 32 | 0.16 and 0.15 dB | 0.30 dB | `make accuracy` |
| same, 4-bit, W = 64 | 0.11 and 0.11 dB | 0.30 dB | `make accuracy` |
| AXI read rate, 200-cycle latency, 16 bursts outstanding, and one client alone | 1.0 beat per clock | 1.0 | `make test-dma` |
| same, one client and all other clients beside two and four clients held at the hold limit | 1.0 beat per clock | 1.0 | `make test-dma` (hold) |
| cells of one alc_slice, 512 couples | 83,002 (mean of 83,365 and 82,639) | | `make pnr-synth` |
| cells of the shared units at two cores: alc_jobq, alc_dma, alc_csr and the top glue | 31,438 (16,158, 10,577, 4,676 and 27) | | `make pnr-synth` |
| cells and macros, two-core 512-couple layout build | 197,442 cells, 83 macros | | `make pnr-synth` |
| alc_siso block layout: cells and macros after the flow, utilization | 41,047 cells, 9 macros, 35.6% | at most 60,000 cells | `make pnr-siso` |
| alc_siso block layout: unrouted nets and router DRC violations | 0 and 0 | 0 | `make pnr-siso` |
| alc_siso block layout: worst setup slack at WC and BC | +179.7 ps and +402.2 ps | 0 | `make pnr-siso` |
| alc_siso block layout: worst hold slack at WC and BC | +50.0 ps and +6.7 ps | 0 | `make pnr-siso` |
| alc_siso block layout: time and peak memory, 4 threads on a shared machine | 97 minutes of flow steps, 14.6 GB (detailed route) | | `make pnr-siso` |
| alc_slice block layout over the saved alc_siso block: cells and macros after the flow, utilization | 46,299 cells, 24 macros, 40.7% | at most 60,000 cells | `make pnr-slice` |
| alc_slice block layout: unrouted nets and router DRC violations | 0 and 0 | 0 | `make pnr-slice` |
| alc_slice block layout: worst setup slack at WC and BC | -100.0 ps (an input port path) and +83.5 ps | 0 | `make pnr-slice` |
| alc_slice block layout: worst hold slack at WC and BC | +58.0 ps and -106.8 ps (an output port path) | 0 | `make pnr-slice` |
| alc_slice block layout: time and peak memory, 4 threads on a shared machine | 122 minutes of flow steps, 23.1 GB (detailed route, 88 minutes) | | `make pnr-slice` |
| cells and macros of the alc_shared block, two cores, flow synthesis before placement | 43,465 cells, 19 macros | | `make pnr-shared-floorplan` |
| alc_shared block floorplan: die, instances with tap, end-cap and tie cells, macros placed | 170.6 by 170.6 µm at 40% utilization, 47,921 instances, 19 macros | | `make pnr-shared-floorplan` |
| worst setup slack, two-core build, slow corner, no wires, after repair_design | +226.2 ps, no endpoint failing, worst inside alc_siso from its window register into the a-priori register of the backward recursion, 29 levels (-938.0 ps as synthesized) | 0 | `make timing-layout` |
| worst hold slack, two-core build, ideal clock, fast and slow corner | -12.3 ps (BC, 1,614 endpoints, all macro input pins driven straight from a flop) and +37.3 ps (WC) | 0 | `make timing-layout` |
| same, one slice at 512 couples | +348.3 ps, no endpoint failing, worst inside alc_siso from its window register into the a-priori register of the backward recursion, 29 levels (-938.0 ps as synthesized) | 0 | `make timing-slice` |
| worst hold slack, one slice, ideal clock, fast and slow corner | -12.3 ps (BC, 372 endpoints, all macro input pins driven straight from a flop) and +11.1 ps (WC) | 0 | `make timing-slice` |
| cells and macros, 16-core 2,048-couple build | 1,406,424 cells (83,233 per slice, 74,696 shared), 659 macros | | `make synth` |
| worst setup slack, 16-core build, slow corner, no wires, after repair_design | +164.8 ps, no endpoint failing, worst in alc_dma_rd from its delivery pointer through the request arbiter into the request queue, 33 levels (-3,490.9 ps as synthesized) | 0 | `make synth` |
| gate-level reset from X, two-core netlist, Icarus | every control output known from cycle 4 after reset | | `make gl-reset` |
| seed sweep, seeds 1001 to 1100 of 30 randomized top-level and unit tests, RTL of commit b0ece9a | 3,000 of 3,000 runs pass | | `make regress` |
| gate-level top-level tests, two-core netlist, Verilator | 64 of 64 pass, 784,906 extrinsic writes checked. In the run of the whole list regs_wdog_live and spec_out_layout failed, because their jobs assumed the 1,024 couples of the test build, and passed when run again after that was corrected | | `make gl-top` |
| gate-level build and run time, 8 cores shared with other builds | 261 s to build and 943 s to run the 64 tests | | `make gl-top` |
| line and branch coverage, merged unit and top-level tests | 99.3% lines (3,170 of 3,193), 98.7% branches (983 of 996), 25 of 25 cover points (78 of 78 cover group bins) | 90% | `make coverage` |
| proofs: FIFO order, arbiter progress, core half ownership | proved by induction (abc pdr) | | `make formal` |
| proof: skid buffer (alc_skid), WIDTH 2, no item lost, repeated or reordered, output held until taken, in_ready_o low in reset, in the cycle after it and only with two items held, one item per cycle with out_ready_i high | proved by induction (abc pdr), 6 s beside the other proofs | | `make formal` |
| proofs: alc_dma delivery, order and limits, with 2 reads, 2 read slots per client and 2 writes, write clients free to leave gaps of any length inside a burst | write path proved by k-induction (smtbmc bitwuzla, depth 2) in 20 s, read path bounded at depth 12 (16-beat bursts) and 13 (1 and 2 beats). The read limits and the write limit are reached by step 6, and each write limit during a gap by step 7 | | `make formal` |
| same, read path unbounded | proved by k-induction (smtbmc bitwuzla, depth 3), 384 s with 1 and 2 beats and 373 s with 1 to 16 beats | | `make formal-deep` |
| proof: each passed descriptor gets exactly one record (alc_jobq), one core, one ring | proved by k-induction (smtbmc bitwuzla, depth 2), 68 s beside the other proofs | | `make formal` |
| same, two cores and two rings, with the RTL assertions except those on the freed remainder and gcd units | bounded, depth 48 | | `make formal` |
| depth at which a fourth record fills and wraps the completion ring, two cores, two rings | step 38 | | `make formal-deep` |
| exactly-once proof (alc_jobq), one core, two rings | proved by k-induction (smtbmc bitwuzla, depth 2), 477 s | | `make formal-deep` |
| proof: job bound, dispatch to record, abstracted single core | 40 cycles, proved (abc pdr) | | `make formal` |
| proof: ring priority (alc_jobq), after the last beat of a descriptor at most two jobs of higher rings are dispatched before it, both fetched before it, one core, two rings | proved by k-induction (smtbmc bitwuzla, depth 3), 141 s beside the other proofs | | `make formal` |
| depth at which a second higher-ring job is dispatched ahead of a watched descriptor, one core, two rings | step 114 | | `make formal-deep` |
| proof: ring CTRL, error capture and CWERR_SLOT change in the cycle of their IRQ_STATUS bit, HALTED and PROD one cycle ahead of theirs (alc_csr) | proved by k-induction (smtbmc bitwuzla, depth 2), 2 s | | `make formal` |
| mutants killed | 64 of 66, rows 17 and 60 waived and proved equivalent (eqy and sby), 33 control and 33 datapath rows, at least one row in every file with logic and two in every such file over 300 lines. Row 64 of alc_derm_sum, also proved equivalent, is kept in the table as replaced and row 77 of the same file takes its place | at least 30, at most two waived | `make mutants`, `make mutants-equiv` |
| CI run, fresh clone, 8 cores and 22 GB free: lint, test, elab, formal, coverage, mutants | 1,975 s (37, 507, 61, 281, 129 and 953 s) | 1,800 s | `.ci/run` |

The accuracy study counts at least 100 frame errors at each point. Its
6-bit W = 32 result at rate 4/5 passes by about one standard deviation of
the estimate. The LSBs used are 0.25 (6-bit, rate 4/5), 0.375 (6-bit, rate
6/7), 1.0 and 1.25 (4-bit), in natural-log LLR units.

The gate-level tests run on the flat netlist of `make pnr-synth`, in which
`syn/gl/gl_cells.py` writes every standard cell in place from its Liberty
function, with the testbench and scoreboard of `make test-top` unchanged.
The smoke job has 752 couples, which the 512-couple netlist rejects as the C
model expects, so on the netlist the smoke test checks only the rejection.

## Known issues

Each item below is a missed target, an unfinished check or a weakness that
is known. None of them corrupts data or hangs the block in the tests run.

| item | reason |
| --- | --- |
| layout not finished | release 1.0 is not made, because `make pnr` passes only its first level. The alc_siso block, laid out with its step input registered and its children split out, passes every check of `make pnr-siso` (0 unrouted nets, 0 router violations, setup +179.7 ps WC and +402.2 ps BC, hold +50.0 ps WC and +6.7 ps BC, 41,047 cells) and is saved in syn/blocks/alc_siso. The alc_slice block has had two runs of `make pnr-slice` over it. The first, with its ports timed from a tree latency of 400 ps, stopped in clock tree synthesis, because 3,497 inputs missed hold by up to 410 ps and hold repair reached its buffer limit. The second, with the latencies of 840 ps (WC) and 400 ps (BC) read from that first tree, routed every net with no router violation and is saved in syn/blocks/alc_slice, but misses at its ports. 856 registers fed from inputs miss setup at WC by up to 100.0 ps and 348 outputs miss hold at BC by up to 106.8 ps (counts from OpenSTA on the saved layout, outside the make targets). The worst setup paths end at the job context registers of alc_core_ctrl, which disp_valid_i loads through a buffer tree of about 200 loads. They sit at about 430 ps of tree latency, while the input delay launches from the 840 ps of the latest flops. The outputs are launched from flops at about 250 ps of tree latency against the 400 ps at which the far side is taken to capture. Register-to-register paths meet, with +121.3 ps of setup at WC and +8.6 ps of hold at BC (OpenSTA on the saved layout with its extracted parasitics, outside the make targets). Every port of alc_slice has since been registered and its port delays taken from the latency of its own port registers, so the saved block no longer matches its sources and has to be laid out again. The alc_shared block (`make pnr-shared`) and the top level (`make pnr-top`) have not been laid out |
| 16-core timing only estimated | the 16-core netlist meets 1,876 ps with +164.8 ps after repair_design (`make synth`), but without wires or a clock tree, because only the two-core build is laid out |
| gate-level runs without timing or X | `make gl-top` is a zero-delay, two-state simulation, so it checks the logic of the netlist but neither its timing nor its handling of unknown values. Unknown values are checked only from X through reset, by `make gl-reset` |
| DMA proofs at reduced limits | the alc_dma proofs run at two clients with the limits reduced to 2 reads, 2 read slots per client and 2 writes. The 16-read and 8-write limits are reached in the Verilator replays, which check the same properties and the induction invariants as concurrent assertions, and in `make test-dma`. The write path is proved unbounded in `make formal`. The read path is proved unbounded only in `make formal-deep`, outside CI, because its proofs take 384 s and 373 s, and CI checks it bounded at depths 12 and 13 (doc/verification.rst section 10) |
| job-queue proofs partial | Exactly-once completion is proved unbounded only at one core, with the descriptor words, the verdict and the remainder and gcd units freed by cutpoints. CI proves it with one ring. With two rings the same proof takes 477 s and runs in `make formal-deep`, outside CI. The RTL assertions of alc_jobq and the watched record are checked only up to depth 48. The job cycle bound (40 cycles) is proved only with fetch and validation abstracted, one core, one ring and every wait at most one cycle. Ring priority is proved at one core and two rings with the same cutpoints (`make formal`), so the overtaking of one higher-ring job by another, which needs three rings, is not proved |
| read clients holding data back | a read client may leave beats untaken only while it has at most four bursts in flight (doc/units.rst section 2, assertion a_hold_rule), so up to four such clients leave the others the full 16 reads (`make test-dma`, tests stall and hold). Eight or more at once, which only builds of more than eight clients allow, can still hold every reorder slot and stop the other clients until one of them takes a beat. The 16-core build stays well short of that in its top-level runs. At most three alc_derm clients held data back at once in perf_tput, perf_tput_rep2 and perf_tput_rep4, holding at most 8 slots and 7 reads, and at most five in full, for 12 of its 44,849 cycles, holding at most 18 slots and 10 reads. The holding clients never held every slot or every read, the 32 slots were never all busy and alc_jobq never held data back (`make perf-top TB_PLUSARGS=+READ_HOLD`, `make test-top-full TB_PLUSARGS=+READ_HOLD`, doc/verification.rst section 2.1). Nothing in the design keeps other job mixes from reaching eight |
| CRC early-stop hold above the planned figure | at N = 2,036 and W = 32 the hold costs 218 cycles against the planned N/8 - (W + D) = 198.5, because backward issue stops for the whole hold. It stays within ceil(N/8) - W, which `make test-core` checks |
| four replicas below the port rate | with four replicas the read port carries 0.83 beats per clock (bursts average 11.4 beats, 15.7 outstanding), so throughput falls to 592.6 Mbit/s. Clients that hold data back did not limit the reads in that run, because they never left the others fewer than 16 slots (`make perf-top TB_PLUSARGS=+READ_HOLD`) |
| coverage gaps | Verilator puts no point on continuous assigns, and toggle coverage is not measured |
| data registers without enables | the branch and pipeline data registers of alc_acs and alc_ext load every cycle to save cells, which costs dynamic power while no step is valid |
| hold before layout | with an ideal clock and no wires, 372 flop-to-macro paths of a slice miss hold at the fast corner by up to 12.3 ps (`make timing-slice`), because the macro models ask 50 ps of hold at both corners. Flop-to-flop paths and ports hold by at least 19.6 ps. The layout flow buffers these paths, as it did in the alc_siso and alc_slice blocks |
| CI time over the half-hour aim | `.ci/run` took 1,975 s on an 8-core machine with 22 GB free and nothing else running, over the 1,800 s aim. make test-top runs its 64 tests one after the other (507 s), and the mutant rows that name test-top (57, 59, 74 and 75) run its whole list, 405 s to 530 s each, so make mutants took 953 s. Stopping a mutant run at the first failing test and running the top-level tests in more than one slot would bring it back under the aim. Beside a layout run in detailed route an earlier version took about 2,050 s, because the run then has 8 GB and 2 build jobs. doc/verification.rst section 7 gives the times of each target |
| layout memory | the detailed route of the alc_slice block peaked at 23.1 GB with 4 threads (`make pnr-slice`), at the limit of a 24 GB machine. That run had a 16 GB swap file, of which up to 8.7 GB was in use while other builds ran beside it. A run without swap was stopped by the kernel in detailed route at 21.7 GB |
| top-level clock tree | the top level has not been laid out. A run of its flow over the two saved slices, stopped after clock tree synthesis without the timing repair of that step (`make pnr-top` with SKIP_CTS_REPAIR_TIMING=1 given to the flow, and the tree latency read with OpenSTA, outside the make targets), gave network latencies from 881 ps (a read buffer macro of alc_dma_rd) to 1,710 ps (the clock pin of a slice) at BC, and from 1,410 ps to 2,468 ps at WC, to which the slices add 445 ps inside. That is about 1.5 ns of skew between the top's own registers and the slices at one corner, within a 1,876 ps period, and far above the 400 ps and 150 ps port latencies of syn/config.mk. The shared units have since been moved into the alc_shared block, so the tree of the top reaches only the clock pins of the blocks and is balanced at those pins. No tree of that top has been built, and the slice-facing port latencies of syn/alc_shared/config.mk (430 ps WC, 250 ps BC) are estimates until a slice block of the present RTL is saved |
| abort under DISPATCH_HOLD | an abort completes only when the ring's passed descriptors can be validated and recorded. They queue in ring order behind the jobs that wait for dispatch, so while DISPATCH_HOLD is set, a job of the aborting ring behind a waiting job of another ring, in the second wait place or in validation, completes only after the hold is cleared and a core has taken the jobs ahead of it. doc/interface.rst section 9.3 states this, and abort_hold_order checks each wait order |
| register timing seen only through reads | RING_HALT and the completion PROD of doc/interface.rst section 5.2 can only be seen through register reads, and the specification gives no cycle for AXI4-Lite read data, so regs_irq_latency checks them only to within two cycles at the top level. `make formal` proves on alc_csr that HALTED and PROD lead their IRQ_STATUS bits by one cycle and that the ring CTRL, the error capture and CWERR_SLOT change in the cycle of theirs, given the event timing of alc_jobq, which the jobq prio task proves (doc/verification.rst section 9.1). The path from the AXI4 write response to the event port is not proved. At the top level, regs_same_cycle fixes the error capture and the ring CTRL change of an abort that ends after a record to the cycle of IRQ_STATUS, through writes that meet that cycle. The CTRL change of an abort that ends two cycles after its own write is checked there only from the cycle after it, because two write responses of the register port come at least three cycles apart |
| stimulus tied to RTL timing | each long-running top-level testbench process (the test sequence, the five channel loops of the AXI memory model, the completion consumer, the ring submitters of axi_rings_small and the table loop of regs_tables) draws from a stream of its own, seeded from +verilator+seed and a fixed name, and the AXI4-Lite driver draws from its own stream and gives the caller's stream state back, so memory latency, backpressure, register polling and record timing no longer move the jobs and profiles that a fixed-seed test draws. tb_ctrl does the same for its test sequence, the read and write sides of its memory model and each core stub. Still tied to timing are draws that a test makes a number of times that the design decides, the order in which processes take the shared tags and buffer addresses (axi_rings_small), the memory models' own draws and the other unit testbenches. The four top-level seed cases and prio_seed1079 of tb_ctrl keep their seeds but no longer replay the stimulus that failed, and the seeding rests on Verilator 5.052 behaviour, which `make test-top` checks first with dv/tb/rng_check.sv (doc/verification.rst section 13) |
| abort and watchdog in one cycle | doc/interface.rst section 10 gives ABORTED when a ring abort reaches a job in the cycle its watchdog expires. The expiry cycle cannot be seen at the ports, so spec_abort_race sweeps the abort across it cycle by cycle and checks one record per job, ABORTED up to one offset and TIMEOUT after it, and ABORT_DONE, but not which offset is the tie |
| validation time | each descriptor that reaches the profile reads now takes about 24 cycles more, because the mask patterns are read twice and the stream lengths are formed step by step for the end check |
| slice output budget behind rd_req_valid_o | the top logic behind the rd_req_valid_o pin of alc_slice (the alc_dma_rd request arbiter into the order FIFO of alc_jobq_fetch) takes 833 ps, over the 750 ps that the slice constraints leave for the far side of an output. The whole path has +458.7 ps before wires (`make pnr-synth-slice` and OpenSTA on the top synthesized with the slice as a black box). These port figures come from unplaced netlists with the tree latencies of the configs |
| mutant kills that rest on seeds | row 59 is killed by the check that no bus valid is high in or just after reset, which fired at cycle 0 in 16 of the 41 top-level tests of the list when it was measured, on their seeds. Row 53 shows that no top-level test reaches the a-priori clip at -217 with an unsaturated result, which only test-siso checks |
| abort windows seen through assertions | core abort_window and abort_window_crc sweep the abort cycle of a half over fixed windows around the end of each kind of half-iteration and around the free of an aborted half (doc/verification.rst section 3). On the RTL from before the two abort fixes of alc_core_ctrl (a half started while alc_siso still flushed, and a job dispatched into a half whose permutation set-up was still being read) they fail through the assertions a_start_engine_idle and a_perm_cfg_reduce, but the scoreboard sees wrong results only for the first and only in CRC mode, so a build without assertions would miss the second. The window after the last step of a decoder-1 pass is placed by the step count of doc/units.rst section 6, not by a port event |
| alc_siso steps during a flush | in_ready_o of alc_siso does not look at its flush, so alc_siso relies on alc_core_ctrl never starting a half-iteration before idle_o, which only assertions check |
| abort waits for the permutation | alc_perm is not cancelled with the fetch, so an abort just after a decoder-1 pass waits up to 12 cycles for a permutation set-up whose result is discarded |
| priority test timing | the stalled phase of tb_ctrl prio waits a fixed 500 cycles per step against a validation latency of about 50 cycles, which the specification does not give. No port shows the end of a validation, and a form that waited on port events instead never reached a ring 0 job dispatched ahead of a waiting ring 3 job (doc/verification.rst section 12), so the fixed waits are kept. The bound of two higher-ring dispatches after a descriptor's last beat, both fetched before it, is proved on alc_jobq at one core and two rings (`make formal`, doc/verification.rst section 9), not at four rings |
