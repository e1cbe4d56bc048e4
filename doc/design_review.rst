Design review
=============

The plan was reviewed before design by reviewers who had only the requirements
and the plan. Each row below is a fault they showed with a concrete case, the
fix now in the design, and the test or run that covers it. The result column
gives the outcome on this release where the test or run was made, and
otherwise says that it was not run and gives the last recorded result. The
known-issues list in the README repeats the rows that have no test.

.. list-table::
   :header-rows: 1
   :widths: 5 24 7 24 22 18

   * - id
     - failing case
     - severity
     - fix
     - test or run
     - result
   * - DR-1
     - With a 32-entry reorder buffer shared under a 16-per-ring quota, rings
       0 and 1 hold 16 filled entries each behind full completion queues, and
       a ring-2 line frame passes every acceptance check but finds no entry.
     - high
     - Static partition per ring (now 32 entries per ring, see LR-5). A line
       frame needs a free entry of its own ring or is dropped and counted.
       RX_MEM and TX descriptors are consumed only when the job can be taken.
       A ring in ERROR retires its entries unwritten.
     - Top-level test ``dr1_full_cq``. Reorder-buffer proof ``rob_order``
       (``make formal``).
     - ``dr1_full_cq`` and ``rob_order``: not run on this release. Both passed
       in the last recorded CI run.
   * - DR-2
     - Channel buffers held until completion: all eight buffers are full, the
       oldest job faults, its re-decode finds no free buffer, and the block
       hangs with ``rx_tready`` low.
     - high
     - A buffer is released when its job's record enters the reorder buffer.
       Re-decode and move copies take freed buffers before new frames.
     - Murphi job model (``make model``, ``jobs_*``). Recovery unit test
       ``all_faulted`` (``dv/rx/run_recovery.sh``): eight jobs fill every
       buffer and each faults once, the copies use the spare buffers and all
       complete retried. Top-level test ``dr2_oldest_fault`` faults the oldest
       job while every buffer is full, and every job completes as the model
       gives.
     - ``all_faulted``: pass (recovery suite, 9 of 9, seed 1, ``make test``).
       ``dr2_oldest_fault``: not run, passed in the last recorded CI run.
       Murphi models: not run.
   * - DR-3
     - Cores 1 to 3 out of service, core 0 reaches its fault limit with a job
       loaded in its other buffer and a line frame waiting. The job is never
       moved and abort never stops the ring.
     - high
     - NO_CORE completion when no other core is in service. A waiting line
       frame drains and completes NO_CORE. Waiting for a core is an abort safe
       point.
     - Murphi job model (``jobs_full``). Recovery unit test ``dr3``: cores 1
       to 3 removed, core 0 faults at a limit of 1 with a job loaded in its
       other buffer and a line frame waiting, and all three complete NO_CORE.
       Dispatch proof ``dispatch_start`` (unbounded, by k-induction). Top-level
       test ``dr3_no_core``.
     - ``dr3``: pass (recovery suite). ``dispatch_start``: pass, proved by
       k-induction. ``dr3_no_core``: not run, passed in the last recorded CI
       run. Murphi models: not run.
   * - DR-4
     - A soft reset in mid-traffic destroys jobs without completions and cuts
       an egress frame without TLAST.
     - high
     - No soft reset. ``rst_n`` resets everything at once. Rings recover by
       abort, and indices are writable only while a ring is stopped.
     - Top-level tests ``reset_regs`` (an access in the first cycle after
       reset), ``abort_restart`` and ``reset_traffic`` (``rst_n`` in
       mid-traffic, then a clean run).
     - Not run on this release. All three passed in the last recorded CI run.
   * - DR-5
     - An all-erasure frame without CRC is marked good after one iteration
       with arbitrary data.
     - medium-high
     - Ternary decision, undecided when erased with V = 0, and a check with an
       undecided position is unsatisfied.
     - Decoder-core vectors with all-erasure and mostly erased frames, and the
       model self-test, and the top-level test ``all_erasure``.
     - model self-test: pass (129 checks). Core vectors and ``all_erasure``:
       not run, passed in the last recorded CI run.
   * - DR-6
     - A message flip after a word's last read is never detected, and unused
       message slots fault every frame from power-up contents.
     - medium
     - Unused slots are written as zero with their word. After the last
       iteration the core sweeps every message word and the unload reads
       every accumulator word.
     - Decoder-core fault tests, including message and accumulator flips
       after decode that only the sweep and unload can find. Every test starts
       from random memory contents.
     - Model self-test: pass (129 checks). Vector check: pass (55 cases). Core
       vectors in the core suite and ``all_erasure``: not run, passed in the
       last recorded CI run.
   * - DR-7
     - With weights [0, 2, ...] the last layer's second phase of iteration 0
       runs while the first phase is in iteration 1 and uses the wrong weight.
     - medium
     - A per-layer tag (weight, iteration, first-iteration flag) travels with
       the layer buffer.
     - Core vectors with a weight table that changes every iteration.
       Murphi pipeline model (``pipe``, and ``pipe_without_tag`` finds the
       case).
     - Not run on this release. The core suite passed in the last recorded CI
       run. Murphi models: not run.
   * - DR-8
     - "Each further parity block from the one before" gives p_1 = lambda_0 +
       p_0, and codewords fail rows 0 and 1 for Z = 16, m_b = 3.
     - medium
     - The exact recurrence is specified, with P^x p_0 from an idle rotator
       and an assertion on the last row.
     - Model self-test: pass. Encoder suite: pass. ``tx_codes``: not run,
       passed in the last recorded CI run.
     - model self-test: pass. Encoder suite and ``tx_codes``: not run, passed
       in the last recorded CI run.
   * - DR-9
     - At Z = 32 the encoder's one column per cycle gives 32 bits per cycle,
       not 256, and the egress idles inside frames.
     - medium
     - The 256-bit figure applies at Z = 256. The specification allows egress
       gaps when Z is below 64.
     - The encoder core testbench takes the uc1 information columns one per
       cycle and reports 256 bits per cycle. ``tx_codes`` runs Z = 16 to 64 through
       the egress sink, which accepts gaps inside a frame.
     - Encoder suite: pass. ``tx_codes``: not run, passed in the last recorded
       CI run.
   * - DR-10
     - The encoder at about 95,000 cells cannot be routed on these machines.
     - medium-high
     - The encoder width follows ``LANES`` and layout routes it reduced.
     - ``DESIGN=crn_enc_core LANES=256 make synth``: 301,788 cells, worst
       slack +439.3 ps as synthesized at the slow corner (73,200 cells at
       64 lanes). The rest of the transmit path and ``make pnr`` of the
       encoder have not been run.
     - Not run on this release. The figures are read from the measured results
       of the README.
   * - DR-11
     - Message words of two edges make every odd-degree layer stall.
     - low
     - Four edges per word, layer-aligned, so reads and writes use at most
       half of the port.
     - Decoder-core vectors on every team code report stalls by cause. Only
       column hazards occur.
     - Not run on this release. The core suite passed in the last recorded CI
       run.
   * - DR-12
     - The column-order rule misses hazards two layers apart and costs more
       than the stall budget.
     - low
     - The rule is stated for every layer distance, applied by the model's
       column-order tool, and stalls are reported by distance.
     - Decoder-core use case 1 case reports stalls by distance (none), and
       the model's column-order tool predicts none.
     - Not run on this release. The core suite passed in the last recorded CI
       run.
   * - DR-13
     - The inverse rotation by Z - s is a rotation by Z when s = 0.
     - low
     - The inverse rotates by (Z - s) mod Z.
     - Shifter proof over every Z up to 16 and every shift below Z
       (``make formal``).
     - ``shift``: not run to its end on this release (see the proofs of the
       verification plan). It passed in the last recorded run of ``make
       formal``.
   * - LR-1
     - Four cores saturated, every channel buffer holds a job that faulted
       once, each waiting for a free buffer on another core. With a fault
       limit above two no core leaves service, so nothing frees a buffer.
     - high
     - One spare channel buffer per core is reserved for re-decode copies,
       and a core runs a copied job before its other loaded frame.
     - Murphi job model: ``jobs_without_spare`` finds the deadlock,
       ``jobs_no_abort_no_remove`` shows the fix. Decoder-core run
       ``spare`` covers the core's third buffer, and recovery unit test
       ``all_faulted`` its use by the dispatcher. Recovery unit tests
       ``two_out_pick`` and ``two_out_moves`` take cores 1 and 2 out of
       service, so that moved jobs fault and jobs wait on a core that holds
       only faulted jobs.
     - ``all_faulted``, ``two_out_pick`` and ``two_out_moves``: pass
       (recovery suite, 21 of 21, seeds 1 to 3). Core run ``spare``: not
       run, passed in the last recorded CI run. Murphi job models: pass,
       ``jobs_without_spare`` finds its deadlock.
   * - LR-2
     - A flip in the reorder buffer turns a DECODE_FAIL record into OK, or a
       flip in write staging reaches memory after the CRC check, so wrong
       data is delivered marked good.
     - high
     - Every shared RAM holding records, job data or code entries carries
       SECDED, corrects on read and logs. A double error gives ECC_ERROR.
     - Built for the reorder buffer and the DMA return and staging buffers.
       The DMA testbench flips return-buffer bits (corrected, and a double
       error reported) and write-staging bits during a write (corrected and
       logged, and a double error answered with the ECC flag that completes
       the job ECC_ERROR). Top-level test ``rob_flip`` flips a bit of a held
       DECODE_FAIL record: every completion matches the model and the fault
       log holds the corrected error.
     - DMA suite: pass (11 checks). ``rob_flip``: not run, passed in the last
       recorded CI run.
   * - LR-3
     - A line frame that pauses mid-frame holds a load bus that arbitrates
       only at frame boundaries, blocking re-decode copies and memory frames.
     - medium
     - The load bus is arbitrated per column word. Each source keeps its own
       destination buffer and column index.
     - Top-level test ``paused_line``. The memory frames complete during the
       pause, and the resumed line frame completes.
     - Not run on this release. ``paused_line`` passed in the last recorded CI
       run.
   * - LR-4
     - A payload read error in a TX job that has sent beats leaves the egress
       frame without TLAST, or sends it with a matching CRC.
     - medium
     - Any TX error after the first egress beat ends the frame with TLAST and
       ``tx_tuser`` set before the error completion.
     - Top-level test ``tx_read_errors`` returns SLVERR and DECERR before
       and after the first egress beat and ``tx_abort`` aborts at random
       beats. Every cut frame ends with TLAST and ``tx_tuser`` set before its
       completion. ``tx_abort`` misses its cover point of an abort before the
       first beat (README known issues).
     - Not run on this release. ``tx_read_errors`` passed in the last recorded
       CI run. ``tx_abort`` is a known failure (its cover point).
   * - LR-5
     - One re-decode holds a ring's head for about 17 quarter-frame times, the
       16 reorder entries fill, and two good line frames are dropped.
     - medium
     - 32 reorder entries per ring, and a re-decode runs before a core's other
       loaded frame.
     - 32 entries per ring are built and exercised by ``dr1_full_cq``. The
       re-decode order is built and checked by an assertion of the
       dispatcher checker. The case itself has no test yet.
     - Not run on this release. ``dr1_full_cq`` passed in the last recorded CI
       run.
   * - LR-6
     - A code is committed 256 times while an encoder table bank still holds
       its old table. The bank's tag (code id and 8-bit generation) matches
       again, so the next TX job encodes with the old code's table.
     - high
     - A commit or invalidation of a code drops every table bank that holds
       that code, and a build that sees such a commit while it runs serves
       only its own job and is not kept.
     - Encoder unit test ``stale`` (255 commits bring the generation back
       while a bank holds the old table, a different code is loaded, and a
       commit arrives during a build). On the earlier RTL it fails the
       last-row assertion.
     - ``stale``: pass (``dv/enc/run_encoder.sh``).
   * - LR-7
     - An abort and an unload fault ask the unload to stop jobs in the same
       few cycles. The kill request lasted one cycle and named no job, and a
       second kill was not sent while one was in flight, so a fault kill was
       lost, the wrong job was stopped, or a job completed twice.
     - high
     - Each core keeps its own kill entry naming its buffer. The dispatcher
       offers one kill at a time and holds it until the unload takes it, and
       the unload ends only the job that the kill names.
     - Recovery unit test ``kill_meet`` (an abort meets an unload fault, then
       two cores ask for kills in one cycle, then every core faults in its
       unload). On the earlier RTL it fails with 10 errors.
     - ``kill_meet``: pass (recovery suite, 18 of 18).
   * - LR-8
     - A frame is placed in a copy's source buffer in the cycles after the
       copy ends, while the copy's last channel parity event is still on its
       way, and the fault record names the new frame.
     - medium
     - The copied job's ring and descriptor index are kept from the copy
       start, and copy events are named from them.
     - Recovery unit tests ``copy_name1`` to ``copy_name3`` place the new
       frame 1, 2 and 3 cycles after the copy ends. By reading the core, its
       last copy event leaves before the copy ends, so the earlier RTL also
       passed them.
     - ``copy_name1`` to ``copy_name3``: pass (recovery suite).
   * - LR-9
     - TX jobs alternate between the use case 1 code and a Z = 64 code, or
       three codes rotate. At Z = 64 a block column is one egress beat, so the
       encoder's parity latency and the punctured columns reach the port, and
       a table build of up to 640 entries at one entry a cycle is longer than
       a Z = 64 frame.
     - medium
     - The core copies its row sums into a parity set with its own rotator, so
       the next job's information columns enter while the parity drains, and
       only columns with transmitted lanes are sent. Four table banks are
       replaced least recently used first, and a build places a whole pool
       word a cycle. The egress queue keeps a lead of up to seven beats,
       built by wide frames while the port takes every beat, which covers
       the four cycles a Z = 16 frame needs for its first beat.
     - Top-level tests ``tx_b2b_alternate`` and ``tx_b2b_rotate``, and the
       256-lane transmit path test ``uc1_rotate``.
     - ``tx_b2b_alternate``: see the README's measured results.
       ``tx_b2b_rotate``: passes, 0 idle cycles between 9 frames. With four
       banks and a queue of two beats it idled 3 cycles before each Z = 16
       frame (``uc1_rotate``, 9 in all).
   * - LR-10
     - Combined line frames share the read channel with memory frames, and
       reads are answered after 200 cycles. First-copy bursts queue behind
       frame bursts on the read data channel, so the combiner runs dry and
       ``rx_tready`` falls in the middle of a combined frame.
     - medium
     - The read engine serves first copies first: their bursts win the
       address arbitration, 16 read slots are kept for them, and the frame
       client has one burst in flight while a first copy is in flight
       (microarchitecture, DMA clients).
     - Top-level test ``arq_shared_reads``, DMA suite ``copy_priority``,
       ``read_reserve``, ``copy_line_rate`` and ``frame_cap``.
     - Known failure. Against the same frames without combine, five of the
       six combined frames are within L + 16 and none stalls later, but one
       frame waits longer than its twin for a core buffer before its first
       beat and ends beyond L + 16 (figures in the README known issues).
   * - LR-11
     - A job whose decode fails with save on failure runs its save pass while
       the write engine holds ready low. A column of the save pass leaves two
       beats, its hard beat and one cycle later its erase beat, and the room
       check for the next column did not count an erase beat still owed, so
       the 16-beat output queue took a 17th beat and overwrote the beat it
       offered to the write engine (``random_traffic``, seed 1, 256 lanes).
     - high
     - The save pass takes a column only with room for the beats in the
       queue, two per column in the packing pipeline and the owed erase beat.
     - Top-level test ``random_traffic``. Unload checker assertions
       ``out_room`` and ``out_no_overflow``. Unload suite cases that hold the
       write ready low in runs of 4 to 24 cycles.
     - ``random_traffic``: passes on seeds 1, 2 and 3 at 256 and at 64 lanes.
       The unload suite fails ``out_room`` on the earlier RTL on seeds 1 to 5
       and passes 42 of 42 now.
   * - LR-12
     - A TX ring is aborted while job A's last beat is offered and held by
       ``tx_tready`` low, and job B of the same ring is already taken by the
       encoder. The specification lets A complete OK and lets B send no beat.
     - high
     - The egress stage counts the beats of earlier frames still queued ahead
       of the frame it fills. A frame cut while that count is not zero has
       offered no beat, so its queued beats are dropped and it sends nothing.
       A ring's CONTROL write completes one cycle later, once the ring
       manager has taken it, so the abort is in force in the cycle its write
       completes.
     - Top-level tests ``tx_abort_held`` (16 abort points around A's last
       beat) and ``tx_abort`` (the job behind a held last beat). Transmit
       path test ``abort_held`` (18 abort points). Control suite check that
       a ring aborts in the cycle its abort write completes.
     - ``tx_abort_held``: passes 16 of 16 rounds, B silent in 14 and cut
       only after its first beat was offered in 2. ``abort_held`` fails 6 of
       18 rounds on the earlier RTL and passes on seeds 1 to 3.
