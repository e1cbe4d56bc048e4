# Caroni-LDPC

Caroni-LDPC is a hard-input QC-LDPC encoder and decoder subsystem for a
laser-communication modem ASIC. Frames arrive on a 64-bit line stream with a
per-bit erasure flag, or from memory, are decoded by up to four layered
Gallager-E decoder cores, and leave as decoded information in memory with one
completion entry per job. Encode jobs read information from memory and leave
as codewords on a 64-bit transmit stream. Software drives the block through
eight descriptor rings and an APB4 register block. The RTL is SystemVerilog for
one 600 MHz clock on ASAP7.

```
 APB4 ──► crn_ctrl: registers, 8 rings, completion queues, irq, fault log, crn_stats ──► irq
              │ descriptors                                        ▲ completions
              ▼                                                    │
 AXI4-S ─► crn_ingress ─► crn_derate ─► crn_arq_combine ─► load bus ─► crn_dec_core x4 ─► crn_unload ─► crn_rob
 (line)                                  ▲ first copies     ▲   ▲ copies   │ ▲   (pack, CRC-32,  (32 entries
                                         │                  │   └──────────┘ │    count, save)   per ring)
                                         │           crn_mem_src     crn_code_store / crn_layer_seq
                                         │                  │
 AXI4 ◄──────────────────────── crn_dma_rd / crn_dma_wr (descriptors, frames, first copies,
 manager                         payloads, decoded data, saved copies, completion entries)
                                         │ payloads
                                         ▼
                     crn_enc_in (CRC-32) ─► crn_enc_core (8 rotators, parity) ─► crn_enc_out ─► AXI4-S egress
```

## Features

- Four decoder cores (`NUM_CORES`), each decoding one frame with Z lanes in
  parallel (`LANES` = 256), layered Gallager-E with ternary messages, a
  per-iteration weight table, early termination and an undecided state for
  erased positions.
- Second phase of layer l overlapping the first phase of layer l+1, a column
  scoreboard that stalls on hazards, a two-stage cyclic shifter for any Z
  that is a multiple of 4 from 16 to 256, and a channel store of two buffers
  plus a spare for re-decode copies.
- Codes loaded at run time: 16 resident codes in a 12,288-entry SECDED code
  pool, validation of every rule on commit, generations so that a code can be
  reloaded with frames of the old one in flight.
- Line ingress with frame acceptance, drops, length checks and
  de-rate-matching of shortened and punctured positions. Frames from memory.
- ARQ combining (`ENABLE_ARQ`): a line retransmission is merged column by
  column with a first copy read from memory ahead of the line, and positions
  where the two disagree become erasures.
- Output packing of the information or the whole codeword, CRC-32 check and
  corrected-bit count, saved channel copies on failure.
- 256-bit AXI4 manager with 32 read bursts and 16 write bursts in flight,
  bursts that never cross 4 KB, SLVERR and DECERR handling, and return
  buffers sized for a read latency of 200 cycles (256 beats for first copies,
  128 for memory frames).
- Reorder buffer with 32 entries per ring, completions in descriptor order per
  ring, written only after the job's data writes have their responses.
- Parity on every core RAM word with a post-decode sweep, SECDED on shared
  RAMs, per-core watchdog, and core service control. A fault log whose
  records name the job, fed by a four-event queue per core and per reorder
  buffer, so that the records plus the lost count account for every event.
- Fault recovery: a job whose core faults is copied over the load bus from its
  retained channel buffer into a free or spare buffer of another core and
  decoded once more, marked retried. A second fault completes REPEAT_FAULT, a
  core leaves service at FAULT_LIMIT or by register and its loaded jobs move,
  and a job with no other core in service completes NO_CORE.
- Statistics (`ENABLE_STATS`): 48-bit counters per ring and per core, read
  through a snapshot.
- Encoder for TX jobs: payload read from memory, zlib CRC-32 insertion,
  dual-diagonal parity with eight rotators into 32 row-sum registers at one
  block column per cycle (256 bits per cycle at Z = 256), rate matching and a
  64-bit egress with TLAST, TDEST and a discard beat on abort or read error.
  Jobs overlap: the descriptor, code lookup, table build and payload read of
  the next job run while the current one encodes and leaves, and the
  column-ordered tables of four codes are kept in four banks.

The interface specification is `doc/interface.rst`. The units and their
interfaces are in `doc/microarchitecture.rst`, and the C register header is
`sw/crn_regs.h`.

## Status

The block is not yet a release. It decodes line and memory frames on the
decoder cores, combines line retransmissions with their first copies,
re-decodes a job whose core faults on another core, counts statistics, and
encodes TX jobs back to back, with the receive path, DMA, control and code
memory around them. Every unit of the specification is built, and each of
`ENABLE_ENCODER`, `ENABLE_ARQ` and `ENABLE_STATS` removes its unit when 0.

A release passes every sign-off check (`make ci`, `make synth`, `make pnr`
and `make gls`) and has no known data corruption or hang. The checks that
still fail are listed under Known issues with their measured figures.

## Running

The test command is:

```
bash .ci/run
```

It installs ccache, GNU time and the Python packages of
`dv/model/requirements.txt`, checks that Verilator, slang, Yosys, SymbiYosys,
Icarus Verilog and Python are present, and runs `make ci`. That starts `make
formal`, `make elab`, `make lint` and the mutants' targeted tests in the
background, runs `make test` and then `make coverage` in the foreground, and
ends with one line `N passed, M failed`. Before that line, one line per step
gives the step's wall time, CPU time and the memory of its largest process,
and one more line gives the CPU time of the whole run.

CI is planned for a machine with two cores. In `make test` the top-level
suite starts first, because its builds and its tests are the longest chain.
The unit suites fill the other cores, the longest first and as many at a time
as there are cores, each with two build jobs at a lower priority. The unit
testbenches compile at `-O0` except the decoder core's, which runs long
enough to need `-O1`, and they share one compiled Verilator runtime. The
top-level tests run one per core, each on the testbench of its build in
`dv/top/tests.txt`. Most run on a 64-lane build. The tests with a Z = 256
code and the tests that measure a figure below run on a build with the
default parameters (256 lanes), and the tests that need an option off run on
64-lane builds with that option off. Every one of these builds carries the
coverage counters. Every time limit in the scripts allows for two shared
cores, as the Continuous integration section of Top-level verification
describes. Other targets:

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build and each build with one option off (`rtl/build_*.f`) |
| `make test` | model self-test, vector check, unit testbenches, decoder-core vectors, top-level tests |
| `make elab` | Yosys elaboration of each build with checks for latches, loops and driver faults |
| `make formal` | SymbiYosys proofs under `dv/formal` |
| `make model` | the Murphi models of `doc/protocol_models.rst` (needs the Debian package rumur) |
| `make mutants` | the mutant table of `doc/mutants.rst`, each row against its unit's whole suite |
| `make mutants-ci` | the rows with a targeted command, as `make ci` runs them |
| `make montecarlo` | BSC Monte Carlo of the use case 1 code |
| `make soak` | `uc3_flips` and `random_traffic` on seeds 2 and 3, outside CI |
| `make coverage` | line, branch and cover point coverage per RTL unit, merged from the data that `make test` leaves (`make ci` runs it after the tests) |
| `make synth`, `make pnr` | the OpenROAD flow of `doc/implementation.rst`; `make synth` times the full design with the cores as timing models and counts the cells of each build |
| `make gls` | the synthesized netlists of `crn_ctrl`, of a 32-lane decoder core and of `crn_top` at one core and 32 lanes (hierarchy kept) in Icarus, from X with only the reset applied |

## Measured results

Figures are in cycles of the 600 MHz clock and come from the make target
named in each row. Timing figures of whole units are from synthesis, and
layout figures are in `doc/implementation.rst`.

| figure | target | measured | target that measured it |
|---|---|---|---|
| use case 1: information throughput, rate-13/16 code in a column order that meets the stall-free rule of the interface specification (Codes), N = 32,768, Z = 256, 480 circulants, ten iterations, back-to-back line frames, four cores | at least 10 Gb/s | 12.75 Gb/s (12 frames, 319,488 bits in 15,030 cycles) | `make test`, top-level test `uc1_throughput` |
| use case 1 from memory: the same frames as RX_MEM jobs, every read answered 200 cycles after its address | at least 10 Gb/s | 12.75 Gb/s (12 frames, 319,488 bits in 15,029 cycles) | `make test`, top-level test `uc1_mem_throughput` |
| use case 2: last input beat to last output beat, the use case 1 code in the same column order, ten iterations, idle core | at most 7,500 cycles | 4,989 cycles | `make test`, top-level test `uc2_latency` |
| one decode of the use case 1 code, ten iterations, start to unload done | at most 6,389 cycles | 5,043 cycles (4,838 of them decoding), no stall of any cause | `make test`, decoder-core suite (`uc1_fixed10_0`) |
| use case 3: 400 single-bit flips forced through the RAM wrappers during a back-to-back stream of 360 frames | no frame marked good with wrong data, every code flip corrected, every message or accumulator flip re-decoded once, every flip explained | 400 flips forced, 103 logged, 3 jobs re-decoded once, 16 repeat faults, 0 unexplained, 0 CORE_FAULT completions without a logged fault, 0 frames marked good with wrong data (seed 1). On commit `4d9ca52`, the RTL of this release, seed 3 passes `make soak` and seed 2 meets every requirement of the row (0 frames marked good with wrong data, 0 unexplained, 119 logged, 12 repeat faults) but fails the test's cover check, because none of its re-decoded jobs completed without a second fault (see Known issues) | `make test`, top-level test `uc3_flips` |
| soak runs outside CI: `uc3_flips` and `random_traffic` on seeds 2 and 3, `reset_points` on seeds 2 and 3 | pass | 5 of 6 pass on commit `4d9ca52`, the RTL of this release: `random_traffic` seeds 2 and 3, `uc3_flips` seed 3 and `reset_points` seeds 2 and 3. `uc3_flips` seed 2 fails its cover check (see Known issues). About 125 s each for `uc3_flips` on 8 cores | `make soak`, `dv/top/run.sh reset_points <seed>` |
| use case 4: a frame that exhausts its iterations | delivered flagged with its unsatisfied-check count and CRC result, rings keep running | as targeted | `make test`, top-level tests `decode_fail`, `arq_uc4` |
| encoder core, use case 1 code (Z = 256), information columns without backpressure | one block column (256 bits) per cycle | 104 columns in 104 cycles, 256 bits per cycle | `make test`, encoder core suite |
| TX back-to-back use case 1 frames, `tx_tready` always high, every read answered after 200 cycles | no idle egress cycle after the first frame | 0 idle cycles over 6 frames (3,072 beats in 3,072 cycles) | `make test`, top-level test `tx_b2b` |
| TX back-to-back frames alternating the use case 1 code and a Z = 64 code, same conditions | no idle egress cycle | 0 idle cycles (2,136 beats in 2,136 cycles) | `make test`, top-level test `tx_b2b_alternate` |
| TX back-to-back frames rotating the use case 1 code, a Z = 64 code of 512 circulants and a Z = 16 code, same conditions | no idle egress cycle after the first frame, except inside frames of Z below 64 | 0 idle cycles between 9 frames and inside the Z = 64 frames; 3 idle cycles inside the three Z = 16 frames, which the specification allows | `make test`, top-level test `tx_b2b_rotate` |
| use case 1 TX frame, PRODUCER write to last egress beat, `tx_tready` always high | none given | 757 cycles (worst of three frames) | `make test`, top-level test `tx_uc1_cycles` |
| combined line frame at Z = 256: extra `rx_tready` low cycles against the same frame without combine, L being the first first-copy read's latency to its first beat, and later in the frame | at most L + 16 in all, within the first eight columns, and none later when the first copy's beats return back to back, for L up to 200 | L + 12, then none, at L = 20, 100 and 200 (`arq_rate`). With eight use case 1 memory frames sharing the read channel and every read answered after 200 cycles, six combined use case 1 frames at L = 201 to 213 against the same six frames and memory frames without combine, seed 1: five frames within L + 16 and no extra stall after the start, but frame 5, held 74 cycles before its first beat against its twin's 17, has L + 69 (fails, see Known issues) (`arq_shared_reads`) | `dv/rx/run_arq.sh`, test `arq_rate`; `make test`, top-level test `arq_shared_reads` |
| line frame's wait for its descriptor, L being the longest time from a read burst's address handshake to its last data beat over every read burst at one read latency, the worst case with the descriptor read queued behind 22 to 25 frame and first-copy bursts, read latency set to 20, 100 and 200 cycles | at most 2L + 80 | 354, 437 and 539 cycles against 770, 920 and 1,134 (L = 345, 420 and 527), seed 1 (363, 437 and 540 on the release before). The unloaded latency, a figure only, is 22, 102 and 202 cycles | `make test`, top-level test `desc_wait` |
| DMA bursts in flight | 32 reads, 16 writes | 32 reads, 16 writes | `make test`, DMA suite |
| unload of 128 columns at Z = 256 | about 135 cycles | 139 cycles (136 before the output queue moved into a RAM with a prefetch stage; the suite's limit is 140) | `make test`, unload suite |
| decoder core at 256 lanes, slow corner, ideal clock | no negative slack after `repair_design` | 335,932 cells, 90,320 µm², -386.4 ps as synthesized, +480.8 ps after `repair_design` | `make synth` (its decoder core block) |
| full default `crn_top`, cores as timing models, slow corner, ideal clock | no negative slack | passes on commit `40468ca`: 2,113,123 cells, 494,602 µm² (top level 429,539 cells, four decoder cores, one encoder core), +59.6 ps as synthesized and after `repair_design`, 2,598 s of wall time with the blocks and builds side by side. Eleven paths of shared units keep less than the +300 ps that layout needs (see Known issues), and the RTL changed after that commit was not synthesized in the full design | `make synth` |
| cells of the builds without the encoder, the combiner or the statistics | counted | without the encoder 1,680,133 cells, 437,058 µm²; without the combiner 2,098,371 cells, 491,006 µm²; without the statistics 2,075,527 cells, 488,780 µm² (commit `40468ca`) | `make synth` |
| shared units on their own, slow corner, after `repair_design` | no negative slack | `crn_ctrl` 51,979 cells +348.7 ps, `crn_dispatch` 62,469 cells +44.2 ps at the parameters `crn_top` gives it (-34.9 ps before its fault limit compare was registered), `crn_unload` 56,389 cells +516.6 ps, `crn_rob` 12,422 cells +329.4 ps, `crn_ingress` 19,708 cells +345.0 ps, `crn_arq_combine` 8,997 cells +567.1 ps, `crn_dma_rd` 34,710 cells +462.6 ps, `crn_dma_wr` 15,746 cells +592.0 ps, `crn_enc_pack` 28,267 cells +390.6 ps, `crn_enc_table` 35,912 cells +387.4 ps, `crn_code_table` 37,199 cells +390.1 ps (an earlier commit), each also as synthesized. A unit alone charges each port 30 percent of the period. Measured with `FLOW_CORES=2` on a shared machine at a load average of 11 to 25 on 8 cores, where the same RTL moved by up to about 40 ps between runs | `DESIGN=<unit> make synth` |
| layout of each block at both corners with extracted parasitics | every net routed, no DRC violation, no negative setup or hold slack | `crn_irq` passes (3,928 cells, setup +548.0 ps at WC and +833.8 ps at BC, hold +28.7 and +11.5 ps, 0 DRC violations). `crn_arq_combine` and `crn_rob` were stopped in detailed routing for time, and the other blocks were not run | `make pnr` (one block per run, see `doc/implementation.rst`) |
| gate-level runs from X with only the reset applied | every control output known after reset, one decode and one top-level test pass | 17 of 17 on commit `a3f66d3`: `crn_ctrl` 5 of 5, the 32-lane decoder core 4 of 4 (reset, decode, unload) and the subsystem test `tb_gls_top` 8 of 8 on a 499,077-cell netlist of `crn_top` at one core and 32 lanes with its hierarchy kept (every output, data included, known from the release of the reset, a code load, a TX job and a line frame decoded and completed, 964 cycles). 25 minutes of wall time with the three syntheses side by side (`crn_top` 1,202 s) on a shared machine | `make gls` |
| statistics unit (`crn_stats`), slow corner, ideal clock | no negative slack | 32,769 cells, +364.6 ps after `repair_design` (32,334 cells and +374.4 ps before the single-event counters held their all-ones compare in a register, the same paths moving with the spread between runs) | `DESIGN=crn_stats make synth` |
| encoder core (`crn_enc_core`) at 256 lanes, slow corner, ideal clock | no negative slack | 339,861 cells, 43,693 µm², +78.6 ps as synthesized and after `repair_design` (commit `40468ca`) | `make synth` (its encoder core block) |
| mutants | 30 or more, every survivor killed, proved equivalent or one of at most two waivers | 211 rows, each with a targeted command, 163 of them run on one schemata build per test script and selected at run time; five leave the table because their lines were rewritten (M149, M151, M158 to M160) and five because they do not build (M82, M90, M92, M125, M163); every other row is killed or proved equivalent (M58, M85, M95, M134, M161, M171 to M173), except the one waiver M39. M27, a waiver before, is killed since a job counts in its code's generation from its snapshot (commit `4d9ca52`, seed 1) | `make mutants-ci` (in `make ci`) |
| RTL coverage | at least 90% of lines and of branches in every unit, every cover point hit | unit and top-level suites together: every unit at 90% or more of lines and branches (lowest `crn_dma_rd` 92% of lines, `crn_enc_pack` 93% of branches); 181 of 183 cover points hit, the other 2 listed with their reasons as known misses; every exclusion checked against the line its reason names. Commit `4d9ca52`, seed 1 | `make test`, then `make coverage` (both in `make ci`) |
| `bash .ci/run` | at most 150 CPU-minutes, at most 100 minutes wall on 2 cores, about 30 minutes wall on 8 cores | passes all three on the machine measured, with a thin CPU margin there (see Known issues). Commit `54998ef` in a fresh clone with an empty HOME, confined to two cores (`taskset -c 0,1`) on an otherwise idle machine: 3,969 s (66 minutes) of wall time and 7,908 CPU-seconds (131.8 CPU-minutes), `1273 passed, 0 failed` (`arq_shared_reads` reported KNOWN). CPU-seconds per step: `make test` 5,001, mutants 2,510, elaboration 223, lint 112, formal 52, coverage 10. The same machine ran the code before the last mutant change in 8,459 CPU-seconds (141 minutes, mutants 3,387), where the release before had run in 4,464 CPU-seconds (74 minutes) on the machine of its own run. The release before took 249 CPU-minutes on an idle 8-core machine; the figures before and after are in Top-level verification, CPU time | `bash .ci/run` |
| protocol models | no error, counterexamples where expected | 7 of 7 configurations as expected (not run on this release) | `make model` |
| proofs | pass | 6 of 6 pass, all unbounded; the dispatch and reorder buffer proofs by k-induction. On a shared machine with a load average above 20 on 8 cores, the six proofs took 23 s of wall time and 17 CPU-seconds, against 849 s and 564 CPU-seconds (`rob_progress` 383, `rob_order` 161) before the reorder buffer proofs asserted their state invariants | `make formal` |

BSC Monte Carlo of the use case 1 code at ten iterations without early
termination, 256 frames a point, information bits (`make montecarlo`):

| crossover p | frame error rate | bit error rate | frames not converged |
|---|---|---|---|
| 0.004 | 3.9e-3 | 5.9e-7 | 1 |
| 0.006 | 0 | 0 | 5 |
| 0.008 | 3.9e-3 | 2.6e-6 | 6 |
| 0.010 | 3.1e-2 | 3.7e-4 | 21 |
| 0.012 | 6.3e-1 | 7.6e-3 | 173 |

## Known issues

Each line is a failing test, a missed or unmeasured target, a feature not
yet built, or a weakness found by a probe or by reading. None of them fails
CI. A failing top-level test is listed with its reason in
`dv/top/known_failures.txt`, run with a shorter cycle watchdog, and reported
as KNOWN by `make test`.

- Top-level test `arq_shared_reads` (`make test`) fails on seed 1. It runs
  six combined use case 1 line frames beside eight memory frames, reads
  answered after 200 cycles, then the same frames without combine, and
  compares each frame's `rx_tready` low cycles with its twin. Frames 0 to 4
  are within L + 16 (the smallest margin 4 cycles). Frame 5 is held 74
  cycles before its first beat is taken, against 17 for its twin, so its
  extra is 282 cycles against a bound of 229, and no frame stalls more than
  its twin after its start. The comparison depends on how long each frame
  and its twin wait for a core buffer, which moves with the timing of the
  other jobs: on the release before, frame 5 was held 37 cycles (extra 244
  against 228), and before the code table installed a commit in the cycle
  its check ends the same frame's twin waited 176 cycles and the test
  passed. The memory frames' beats come between the first copy's on the
  read channel, so the specification's total of L + 16 applies there but
  its promise of no later hold does not. The later first-copy bursts reach
  their first beat up to 437 cycles after the address.
- Top-level test `desc_wait` (`make test`) meets 2L + 80 with L measured
  over every read burst of each read latency, as the specification defines
  L. That L is 345 to 527 cycles under the test's worst-case load, whereas
  the unloaded latency is 22 to 202 cycles. With the unloaded latency the
  worst wait at a set latency of 20 cycles (354 cycles) would exceed 2L + 80
  (124), so software cannot size the bound from the unloaded latency. The
  worst-case trials do not reach the bound either: the descriptor read takes
  332 to 518 cycles behind 22 bursts, and the frame waits 22 cycles more.
- An unload stopped by a fault leaves the output it already wrote, as the
  specification allows, so a job that then completes REPEAT_FAULT can have
  written output.
- The unload takes a kill one cycle after it is offered, and a kill held
  by the dispatcher for longer is exercised only by the recovery testbench's
  unload model. In the unload unit suite no kill arrives after the job's
  record is written (seeds 1 to 20), so that branch and its check have not
  run.
- The default build maps every RAM that use case 3 flips to macros, so the
  flip port of the flop arrays is exercised only by unit tests. One flip is
  requested per clock edge, so faults of two sources in one cycle meet only
  by chance at the top level. `fault_layer` in the decoder-core suite at 64
  lanes reaches 1 of 3 layer buffer flips.
- Coverage: two cover points are not reached by the top-level tests, 32
  read bursts and 16 write bursts in flight at once (31 and 11 at most),
  although the DMA suite reaches both. They are listed with their reasons in
  `dv/coverage/known_misses.txt`, which `make coverage` reports as KNOWN.
  There is no cover point for backpressure on the AXI B channel.
- Two proved properties have no concurrent SVA twin run in Verilator: the
  scoreboard proof's comparison of the hold and take decisions with a
  reference of the pending columns (the scoreboard checker asserts related but
  different properties), and the retirement bound of `rob_progress`. Found by
  reading the proofs and checkers.
- `crn_ctrl`, `crn_encoder` and `crn_parity_gen` have no mutant rows and
  `crn_shift`, `crn_stats_counter` and `crn_popcount` one each, because the
  fixed operator list finds no other line in them.
- Mutant M39 (equivalent by reading, and a Yosys equivalence run proved
  every output and register bit but the mutated net) is the one waiver
  (`doc/mutants.rst`).
- `make synth` passes on commit `40468ca` with +59.6 ps, but these paths of
  shared units keep less than +300 ps in the full design, as synthesized and
  after `repair_design`: the statistics counters' snapshot high halves
  (+59.6 ps, 24 levels), the burst split of `crn_dma_rd` (+80.3 ps) and of
  `crn_dma_wr` (+153.3 ps), the ring state through the unload to the cores'
  `unld_core_ready` (+144.4 ps), the encoder pack's job cut to its lane mask
  (+154.0 ps) and to the encoder core's geometry (+156.1 ps), the ring state
  to the dispatcher's buffer table (+168.7 ps) and copy rotation
  (+266.3 ps), the encoder table's build read pointer to its fill counts
  (+174.7 ps), `crn_derate`'s lane count to the `rx_tready` output
  (+178.3 ps) and to the combiner's discard count (+286.3 ps), and the
  reorder buffer's record RAM read through its SECDED check (+235.7 ps).
  Each of these was then restructured in the RTL and synthesized on its own
  (see Shared unit timing in `doc/implementation.rst`), but the full design
  was not synthesized again, so their slack in `crn_top` is estimated, not
  measured. Synthesized on its own, the dispatcher meets timing (+44.2 ps at
  the parameters `crn_top` gives it) but its ports from `ring_aborting` to
  the unload kill keep only +44 to +120 ps, and `rob_free` to
  `disp_rob_alloc` +192 ps, against each port's 30 percent budget. The held descriptors of the ring manager (4,096 flops) stay in flops,
  because the ring manager offers every ring's oldest descriptor at once to
  up to four readers and the register-file macros have one read port.
- One decoder core is 335,932 cells against the architecture's estimate of
  110,000 to 150,000. The encoder core has +78.6 ps at the slow corner,
  which leaves little for layout.
- `make pnr` passes `crn_irq` only. `crn_arq_combine` was stopped in
  detailed routing with 446 violations left (1,835 after the first
  iteration, ordinary lower-layer ones that later iterations clear), and
  `crn_rob` at the start of detailed routing, with -0.6 ps of setup at WC in
  the estimate after global routing (the RAM read select, SECDED syndrome
  and the fault log hold's lost count, straight to the `rob_log_lost` port,
  an RTL path that is now registered).
  No block had global routing overflow, and the router's pin access took
  most of each run. The 32-lane decoder core (49,322 cells) is over 40,000
  cells at its smallest width and was not run. `crn_unload` and
  `crn_dispatch` are now laid out unit by unit, which was not run. `crn_dma_rd` (34,382 cells on the present RTL) was not run
  either, and the other blocks were not started. The remaining layouts are
  planned in groups of one flow slot each (`PNR_GROUP`). Layouts of this list have now been attempted three times without
  finishing, so the misses stand with these figures.
- The encoder table's slot RAMs hold the column-ordered code entries without
  check bits, although Faults and recovery in the interface specification
  asks for SECDED on every shared RAM that holds code entries. Found by
  reading, not yet built.
- The unload does not start the next job's unload while a finished job's
  output beats wait for the write channel, so under write back-pressure the
  cores wait for the unload one job at a time. Use case 1 is met, and no
  figure of the specification is missed. Found while writing
  `unload_backpressure`.
- `dma_buffer_flips` picks its bits by 64-bit slices, but a word of the
  write engine's staging buffer holds each 64-bit slice followed by its 8
  check bits. Two flips meant as one double error can therefore land in two
  slices and be corrected as two single errors. The test flips further words
  until an uncorrectable record appears, so it still passes, but with fewer
  double errors than it intends. Found while writing `unload_queue_flips`.
- The reorder buffer corrects a narrow record (only the proofs build one)
  through a path that a fault of that correction was found in by reading
  and fixed. The proofs never feed a damaged record, so that path is not
  tested.
- `make soak`: `uc3_flips` on seed 2 fails its cover check "core fault
  re-decoded" on commit `4d9ca52`. Every one of its 12 re-decoded jobs was
  hit by a second forced flip and completed REPEAT_FAULT, each repeat tied
  to one flip in the log, so no job completed retried after one fault. No
  frame was marked good with wrong data and no fault was unexplained. The
  test forces a flip every 10 to 120 cycles into a busy core's RAMs, so a
  re-decode is often hit again. The same seed passed on the release before,
  and seed 1 in CI re-decoded 3 jobs once.
- Checks that the tests leave out: `cq_error_resume` prints CONSUMER and
  the jobs in flight while the ring is stopped after a failed completion
  write but does not compare them with the specification, and no checker
  asserts that PSTRB stays low in an APB read (the testbench's APB model
  keeps it low).
- `dma_buffer_flips` depends on the order of the random numbers it draws.
  When the APB model's read noise was first drawn from the shared stream,
  the test saw no corrected write-buffer record after 200 flipped words on
  seed 1 and failed. The APB model now draws from its own generator, and the
  test passes, but its reach is a property of the seed rather than of the
  test.
- Two statements of the interface specification come from measurements at
  the ports that no test checks: the first beat of an accepted line frame is
  taken at most 16 cycles after it is presented (Receive jobs), and the
  place of the combining hold: after the frame's first two columns, and in
  up to two parts within the L + 16 total when the first copy starts less
  than 16 beats below a 4 KB boundary (Combining with a first copy).
  `arq_rate` checks the total only and places every first copy on a 4 KB
  boundary.
- The CPU margin of `bash .ci/run` depends on the machine. On the machine of
  this release's run it used 131.8 of its 150 CPU-minutes on two cores. The
  release before (`4d9ca52`) used 74 CPU-minutes on the machine of its run,
  and the same code with only documents changed (`e2e2a32`) used 141 on this
  one: every step's CPU time rose 1.5 to 1.9 times. A single-threaded Python
  loop took 6 to 9 s from one run to the next on this machine, so its speed
  moved with the load of its host.
- The `one_core` build of the top-level tests (one core, 32 lanes, every
  option off) is simulated from random power-up states, but `make lint` and
  `make elab` check only the shipped builds.
- `rtl/crn_top.sv` has about 1,000 lines of logic, most of them port
  connections, and was not split.
- Top-level test `commit_under_traffic` does not saturate the code under
  commit: each 36-cycle commit window sees 2 to 8 completions and 2 to 4 TX
  frames of that code, so the 16-cycle bound is met there with 0 to 4 extra
  cycles but only the code table's unit test (`commit_traffic`) puts a start
  and a completion in every cycle around the commit.
- About 1 to 3% of use case 1 frames at p of 0.008 or less end not converged
  with the team's weight table and are reported DECODE_FAIL (`make
  montecarlo`).

## Repository

| folder | contents |
|---|---|
| `rtl/` | the design, file lists `crn_top.f` and `build_*.f`, lint waivers |
| `dv/` | reference model, testbenches, bound checkers, proofs, Murphi models, mutants, coverage exclusions, gate-level testbenches, team codes (`dv/tests/cases`) |
| `doc/` | specification, microarchitecture, verification plan, design review, protocol models, implementation, mutants |
| `syn/` | flow configuration, constraints and scripts |
| `sw/` | C register header |
| `scripts/` | CI, lint, elaboration, test, soak, coverage, mutant and header scripts |
