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
  bursts that never cross 4 KB, SLVERR and DECERR handling.
- Reorder buffer with 32 entries per ring, completions in descriptor order per
  ring, written only after the job's data writes have their responses.
- Parity on every core RAM word with a post-decode sweep, SECDED on shared
  RAMs, per-core watchdog, fault log with a count of lost events, and core
  service control.
- Fault recovery: a job whose core faults is copied over the load bus from its
  retained channel buffer into a free or spare buffer of another core and
  decoded once more, marked retried. A second fault completes REPEAT_FAULT, a
  core leaves service at FAULT_LIMIT or by register and its loaded jobs move,
  and a job with no other core in service completes NO_CORE.
- Statistics (`ENABLE_STATS`): 48-bit counters per ring and per core, read
  through a snapshot.
- Encoder for TX jobs: payload read from memory, zlib CRC-32 insertion,
  dual-diagonal parity with eight rotators into 32 row-sum registers at one
  block column per cycle (256 bits per cycle at Z = 256), a column-ordered
  copy of the active code rebuilt on a code or generation change, rate
  matching and a 64-bit egress with TLAST, TDEST and a discard beat on abort
  or read error.

The interface specification is `doc/interface.rst`. The units and their
interfaces are in `doc/microarchitecture.rst`, and the C register header is
`sw/crn_regs.h`.

## Status

This release decodes line and memory frames on the decoder cores, combines
line retransmissions with their first copies, re-decodes a job whose core
faults on another core, counts statistics, and encodes TX jobs, with the
receive path, DMA, control and code memory around them. Every unit of the
specification is built, and each of `ENABLE_ENCODER`, `ENABLE_ARQ` and
`ENABLE_STATS` removes its unit when 0. Top-level tests that fail on this
release are listed under Known issues.

## Running

The test command is:

```
bash .ci/run
```

It installs the Python packages of `dv/model/requirements.txt`, checks that
Verilator, slang, Yosys and Python are present, and runs `make ci`. That runs
`make lint`, `make test`, `make elab` and the mutants' targeted tests side by
side, prints one result line per step, and ends with one line
`N passed, M failed`. The test suites also run side by side, and the
top-level tests run one per core on a testbench built once. Other targets:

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
| `make synth`, `make pnr` | the OpenROAD flow of `doc/implementation.rst`; `make synth` also counts the cells of each build |

## Measured results

Figures are in cycles of the 600 MHz clock and come from the make target
named in each row. Timing figures are from synthesis only, because no block
has completed layout yet.

| figure | target | measured | target that measured it |
|---|---|---|---|
| use case 1: information throughput, rate-13/16 code, N = 32,768, Z = 256, 480 circulants, ten iterations, back-to-back line frames, four cores | at least 10 Gb/s | 12.75 Gb/s (12 frames, 319,488 bits in 15,039 cycles) | `make test`, top-level test `uc1_throughput` |
| use case 2: last input beat to last output beat, ten iterations, idle core | at most 7,500 cycles | 4,989 cycles | `make test`, top-level test `uc2_latency` |
| one decode of the use case 1 code, ten iterations, start to unload done | at most 6,389 cycles | 5,025 cycles, no stall of any cause | `make test`, decoder-core suite (`uc1_fixed10_0`) |
| encoder core, use case 1 code (Z = 256), information columns without backpressure | one block column (256 bits) per cycle | 104 columns in 104 cycles, 256 bits per cycle | `make test`, encoder core suite |
| use case 1 TX frame, PRODUCER write to last egress beat, `tx_tready` always high | none given | 1,106 cycles (worst of three frames) | `make test`, top-level test `tx_uc1_cycles` |
| use case 3: 400 single-bit flips forced into the SRAM models during a back-to-back stream | no frame marked good with wrong data, every code flip corrected, every message or accumulator flip re-decoded once | fails: 400 flips forced, 108 read, 114 logged, 29 jobs re-decoded, 29 repeat faults, 0 frames marked good with wrong data, 8 flips not explained and one CORE_FAULT completion without a logged fault (see Known issues) | `make test`, top-level test `uc3_flips` |
| DMA bursts in flight | 32 reads, 16 writes | 32 reads, 16 writes | `make test`, DMA suite |
| combined line frame at Z = 256: extra `rx_tready` low cycles at the start, beyond the first read's latency L, and later in the frame | at most L + 16, then none | L + 12, then none (3 frames, L from 17 to 61 cycles) | `dv/rx/run_arq.sh`, test `arq_rate` |
| unload of 128 columns at Z = 256 | about 135 cycles | 136 cycles | `make test`, unload suite |
| decoder core at 256 lanes, slow corner, ideal clock | no negative slack | 357,958 cells; worst slack -528.6 ps as synthesized (40 failing endpoints), +480.8 ps after `repair_design`; the earlier commit 9813e01 had -151.2 ps and +323.1 ps | `DESIGN=crn_dec_core LANES=256 make synth` |
| statistics unit (`crn_stats`), slow corner, ideal clock | no negative slack | 31,938 cells, worst slack +292.8 ps as synthesized | `DESIGN=crn_stats make synth` |
| encoder core (`crn_enc_core`) at 256 lanes, slow corner, ideal clock | no negative slack | 301,788 cells, 36,780 µm², worst slack +439.3 ps as synthesized (73,200 cells and +501.7 ps at 64 lanes) | `DESIGN=crn_enc_core LANES=256 make synth` |
| top-level testbench build, CPU time | shorter than before | 4 min 0 s of CPU (9 min 57 s before the test program was compiled at `-O0`); that one file takes 42 s at `-O0` against 529 s at `-O1` | `dv/top/run.sh build` |
| `make ci` wall time on 8 cores | about 10 minutes | 19 min 25 s for `bash .ci/run` (19 min 20 s in `make ci`, 140 min of CPU) on a clean clone of an otherwise idle machine; see Known issues | `bash .ci/run` |
| protocol models | no error, counterexamples where expected | 7 of 7 configurations as expected | `make model` |
| proofs | pass | 5 of 5 pass (the dispatch proof is bounded at depth 16) | `make formal` |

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
CI; the failing top-level tests are listed with their reasons in
`dv/top/known_failures.txt`, run with a shorter cycle watchdog, and reported
as KNOWN by `make test`.

- The unload kill (a parity fault found by the unload, or an abort during an
  unload) is wired to the unload unit, but no test injects an unload fault,
  and the recovery unit tests tie `unld_disp_killed` low.
- Top-level test `random_traffic` fails on two of its cover checks (read data
  and B responses out of order across IDs). Every job completes and matches
  the model, but the test makes line jobs only, so its reads use one ID.
- The bound on a line frame's wait for its descriptor (2L + 80 cycles) is
  derived from the fetch path and is not checked against L by a test. The
  ingress checker reports the waits: with seed 1 the longest is 157 cycles in
  `random_traffic` (read latency up to 200 cycles), and no `uc1_throughput`
  frame waits.
- The top-level testbench compares every ring's DROPS with the model at the
  end of a test, but a test stopped by its cycle watchdog ends without that
  comparison, so a drop then shows only through the jobs that follow it.
- Top-level test `reset_points` fails on its own trigger: with seed 1 the
  reset point with read and write bursts outstanding at once is never reached,
  because the memory model answers the writes before the next reads start.
  The other four reset points are reached and every run after them matches
  the model.
- Top-level test `uc3_flips` fails with seed 1 on a CORE_FAULT completion
  without a logged fault, on channel store records that do not match the
  flipped words read, and on accumulator flips read without a record (see
  dv/top/known_failures.txt), so the use case 3 figure is not a pass. The
  other fault recovery tests pass, `redecode_line_rate` included, except
  `all_buffers_faulted`.
- A copy read's channel parity event that waits in the core's one-deep
  register can leave after the copy has ended, and it then names the job of
  any new frame placed in the source buffer meanwhile. This needs decode or
  unload events on every cycle from the copy's last read until the placement,
  and no test reaches it.
- Top-level test `all_buffers_faulted` faults only 5 of its 8 jobs, because
  it cannot tell whether a core's next decode is a re-decode or a loaded
  frame, so the case of every buffer holding a faulted job is not reached.
- Top-level test `abort_unload` stops on a decoder core assertion
  (`core_unload_stable`) after an RX_MEM ring is aborted during a save and
  restarted.
- Fault injection reaches only the RAM macros, one bit of one macro per clock
  edge. The RAM wrappers' flop arrays have no flip facility, and two faults
  from different sources meet in one cycle only by chance.
- Top-level test `tx_abort` fails its cover point of an aborted TX job that
  sent no beat, because no queued TX descriptor is consumed at the abort. The
  test needs an abort timed inside a job's payload read.
- An abort that reaches a TX job after its last beat has left completes OK,
  as the specification says, but `tx_abort` accepts ABORTED there as well, so
  the test does not check that rule.
- `scrub_flip` finds the code pool RAM by the words "pool" or "code_store" in
  the macro paths and flips word 0 of every such macro, so it relies on the
  pool's first word sitting at address 0 of one of them.
- Mutants: M27 (ABORTED answer to a waiting line frame) survives because
  admission answers the held request again from the code lookup a few cycles
  later, and M39 survives as an equivalent mutant by reading, not proved with
  eqy. Both are the two waivers (`doc/mutants.rst`).
- The ten-minute aim of `make ci` is missed. A run of `bash .ci/run` on a
  clean clone with an empty HOME, on an otherwise idle 8-core machine, took
  19 min 25 s of wall time and 140 min of CPU (684 passed, 0 failed). Lint,
  test, elab and the mutants' targeted tests run side by side, so the wall
  time is set by the CPU they need together: the top-level suite (testbench
  builds, then 50 tests one per core) and the 40 mutant rows, each with its
  own build.
- Coverage (`make coverage`) is not set up, so the 90% line and branch target
  is not measured.
- The dispatch progress proof is bounded at depth 16. The unbounded proof did
  not finish in 30 minutes.
- Timing: the decoder core at 256 lanes has -528.6 ps slack as synthesized
  (+480.8 ps after `repair_design`, before any wire delay), after two
  attempts. The worst paths run from the first phase's end-of-layer stage
  through the second phase's ready count (two adders and a zero test) to the
  ready count and the layer buffer read enables (18 and 14 logic levels). A
  shorter zero test is in the RTL but not timed, and registering the layer
  buffer read is not made (`doc/implementation.rst`). `make synth` of the full
  `crn_top` (about 1.5 million cells) did not finish on the shared 24 GB
  machine (ended by the out-of-memory killer in Yosys, then starved of CPU),
  so the full design and the per-build cell counts are not measured, `make pnr` of the
  32-lane core stopped in detailed routing at its time limit, no shared unit
  has been laid out, and the gate-level test of a synthesized netlist has not
  been run. One 256-lane core synthesizes to 359,686 cells, well above the
  architecture's estimate of 110,000 to 150,000.
- The reorder buffer drops a fault event that meets a pending one and has no
  loss output, so LOG_STATUS[31:16] does not count it. The code store counts
  one loss per pool word it cannot queue, not per entry.
- Each DMA read client has a 64-beat return buffer, so a long memory latency
  limits a frame read to 64 beats per round trip.
- A combined line frame at Z = 256 keeps line rate only while every
  first-copy read burst returns within about 60 cycles, because the combiner
  has only the 64 beats of its return buffer in flight. Slower memory holds
  `rx_tready` low inside the frame.
- About 1 to 3% of use case 1 frames at p of 0.008 or less end not converged
  with the team's weight table and are reported DECODE_FAIL (`make
  montecarlo`).
- The encoder runs one job at a time: the next descriptor is taken only after
  the previous job's last information column has entered the core, so back
  to back TX frames are separated by the payload read latency, and the core
  adds five cycles plus m_b parity cycles per job before it takes the
  next job's first column.
- A table build places one code entry per cycle (up to 640 cycles) whenever
  a TX job's code or generation differs from the last one, so alternating
  codes on TX rings pay that time on every job.
- The rest of the transmit path around the encoder core (intake, table, rate
  matcher, egress) has not been synthesized, and the encoder has not been
  laid out.
- A core's copy reads log a channel parity event through a one-deep holding
  register behind the decode and unload events, so a second copy event that
  arrives while one waits is not logged. The copied slice is still erased.

## Repository

| folder | contents |
|---|---|
| `rtl/` | the design, file lists `crn_top.f` and `build_*.f`, lint waivers |
| `dv/` | reference model, testbenches, bound checkers, proofs, Murphi models, mutants, team codes (`dv/tests/cases`) |
| `doc/` | specification, microarchitecture, verification plan, design review, protocol models, implementation, mutants |
| `syn/` | flow configuration, constraints and scripts |
| `sw/` | C register header |
| `scripts/` | CI, lint, elaboration, test, mutant and header scripts |
