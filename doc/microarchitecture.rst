Microarchitecture
=================

This guide describes the units inside ``crn_top`` and the interfaces between
them. What software and the surrounding system see is specified in the
interface specification. Types and widths come from ``rtl/crn_pkg.sv``.

Every handshake in this document is valid/ready. Data is stable while valid is
high and ready is low, and a transfer happens in a cycle where both are high.
A pulse is high for one cycle. All flops use ``clk`` and the active-low
asynchronous reset ``rst_n`` from the reset synchronizer.

Unit ownership
--------------

.. list-table::
   :header-rows: 1

   * - unit
     - modules
   * - control
     - ``crn_regs``, ``crn_ring_mgr``, ``crn_cq``, ``crn_irq``, ``crn_fault_log``,
       ``crn_log_hold``, ``crn_regs_decode``
   * - DMA engine and unload
     - ``crn_dma_rd``, ``crn_dma_wr``, ``crn_unload``, ``crn_unload_ctrl``,
       ``crn_unload_pack``, ``crn_unload_queue``, ``crn_crc32``
   * - code memory
     - ``crn_code_store``, ``crn_code_table``, ``crn_code_check``,
       ``crn_secded_enc``, ``crn_secded_dec``
   * - receive path and top
     - ``crn_ingress``, ``crn_derate``, ``crn_dispatch``, ``crn_rob``,
       ``crn_watchdog``, ``crn_top``
   * - ARQ combiner
     - ``crn_arq_combine``
   * - decoder core
     - ``crn_dec_core``, ``crn_core_mem``, ``crn_check_pipe``,
       ``crn_col_scoreboard``, ``crn_iter_ctrl``, ``crn_core_out``
   * - core support and shared wrappers
     - ``crn_shift``, ``crn_layer_seq``, ``crn_ram_1p``, ``crn_ram_1r1w``,
       ``crn_rst_sync``
   * - encoder
     - ``crn_encoder``, ``crn_enc_in``, ``crn_enc_pack``, ``crn_enc_table``,
       ``crn_enc_core``, ``crn_enc_out``, ``crn_tx_reject``

Shared wrappers
---------------

``crn_ram_1p #(DEPTH, WIDTH, HOLD_RDATA)`` is a one-port RAM with ports
``ram_en``, ``ram_we``, ``ram_addr``, ``ram_wdata`` and ``ram_rdata``. Read
data appears one cycle after an enabled read and holds until the next enabled
access. With ``HOLD_RDATA`` set to 0 a macro-built array is valid only in the
cycle after the read.
``crn_ram_1r1w #(DEPTH, WIDTH)`` has a read port (``ram_rd_en``,
``ram_rd_addr``, ``ram_rdata``, one cycle latency) and a write port
(``ram_wr_en``, ``ram_wr_addr``, ``ram_wdata``, and ``ram_wr_mask``, which
defaults to all ones and selects the bits written). A read and a write of the
same address in one cycle return the old data. Arrays of at most 4,096 bits
are built from flops. Larger arrays are tiled from the ASAP7 macros
(``fakeram7_*`` for one port, which have no write mask, and
``fakeregfile_*`` for 1R1W, which take ``ram_wr_mask``). Neither wrapper
resets its contents.

``crn_rst_sync`` takes the asynchronous ``rst_n`` and produces ``sync_rst_n``,
which asserts at once and deasserts two clock edges after ``rst_n`` rises.

The macro wrappers keep a hold register as wide as the word, because a macro's
read data is not valid in a cycle without chip enable. A user that takes
every word in the cycle after its read turns the one-port wrapper's register
off with ``HOLD_RDATA = 0``, as the decoder core's message RAM does. A 1R1W
read and write of the same address return the old data. Simulations that include the macro
models need a timescale (``--timescale 1ns/1ps``).

``crn_secded_enc #(DATA_W)`` and ``crn_secded_dec #(DATA_W)`` are a
combinational extended Hamming code pair. The decoder outputs corrected data,
``corrected`` and ``uncorrectable``. The code pool uses 26 data bits with 6
check bits. Shared RAMs that hold job data, status or records use 64 data bits
with 8 check bits per slice.

Decoder core
------------

``crn_dec_core #(LANES, CORE_ID)`` decodes one frame at a time from one of its
three channel buffers. Buffers 0 and 1 take new frames, and buffer 2
(``CHAN_SPARE``) is the spare that only re-decode copies fill. The
core loads, decodes and serves copy reads from any of the three in the same
way.

.. list-table:: Decoder core ports
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``load_core_valid``
     - in
     - logic
     - load bus beat for this core, always accepted
   * - ``load_core_beat``
     - in
     - ``load_beat_t``
     - buffer, column and column word
   * - ``copy_core_rd_valid``
     - in
     - logic
     - read one column word of a channel buffer for a re-decode copy
   * - ``copy_core_rd_buffer``, ``copy_core_rd_col``
     - in
     - ``[CHAN_SEL_W-1:0]``, ``[COL_W-1:0]``
     - buffer (0, 1 or 2) and column to read
   * - ``core_copy_rd_valid``, ``core_copy_rd_word``
     - out
     - logic, ``col_word_t``
     - the word, two cycles after the request, lanes of a slice with a
       parity error erased
   * - ``disp_core_start_valid``, ``core_disp_start_ready``
     - in, out
     - logic
     - start a decode, ready only while the core is idle
   * - ``disp_core_job``
     - in
     - ``core_job_t``
     - buffer, code snapshot, iteration limit, early termination
   * - ``core_disp_done_valid``
     - out
     - logic
     - pulse, decoding finished
   * - ``core_disp_result``
     - out
     - ``core_result_t``
     - iterations, converged, unsatisfied count, fault, held from the done
       pulse until the unload finishes
   * - ``unld_core_start``
     - in
     - logic
     - pulse, the unload unit starts taking this core's columns
   * - ``core_unld_valid``, ``unld_core_ready``
     - out, in
     - logic
     - one column per transfer, columns 0 to n_b-1 in order
   * - ``core_unld_col``
     - out
     - ``[COL_W-1:0]``
     - column number
   * - ``core_unld_dec``, ``core_unld_hard``, ``core_unld_erase``
     - out
     - ``[LANES_MAX-1:0]``
     - stored decision bits, channel hard bits, channel erasure flags
   * - ``core_disp_unld_done``
     - out
     - logic
     - pulse, every column was taken and the message parity sweep finished
   * - ``core_disp_unld_fault``, ``core_disp_unld_mem``, ``core_disp_unld_addr``
     - out
     - logic, ``mem_id_e``, ``[15:0]``
     - a parity fault found during the unload or the sweep
   * - ``unld_core_release``
     - in
     - logic
     - pulse, the unload unit is finished with this core
   * - ``disp_core_kill``
     - in
     - logic
     - pulse, stop the current job and return to idle
   * - ``seq_code_req_valid``, ``code_seq_req_ready``
     - out, in
     - logic
     - code pool word request from the layer sequencer
   * - ``seq_code_req_word``
     - out
     - ``[POOL_WORD_W-1:0]``
     - pool word index (entry index divided by 8)
   * - ``code_seq_rsp_valid``, ``code_seq_rsp``
     - in
     - logic, ``code_rsp_t``
     - corrected entries, in request order, never refused
   * - ``core_log_valid``, ``core_log_event``
     - out
     - logic, ``fault_event_t``
     - channel parity events of decode and unload for the fault log
   * - ``core_copy_log_valid``, ``core_copy_log_event``
     - out
     - logic, ``fault_event_t``
     - channel parity events of copy reads for the fault log
   * - ``core_perf_stall``
     - out
     - logic
     - first phase stalled this cycle
   * - ``core_perf_cause``
     - out
     - ``[1:0]``
     - 0 column hazard, 1 message word, 2 layer buffer full, 3 stop decision
   * - ``core_perf_distance``
     - out
     - ``[LAYER_W-1:0]``
     - for a column hazard, layer distance to the pending write

A decode ends with ``core_disp_done_valid``. If ``core_disp_result.fault`` is
set (parity in the accumulators, decisions, messages or layer buffer, or an
uncorrectable code entry with ``code_ecc``), no unload follows and the core is
idle again. Otherwise the core waits for ``unld_core_start``, streams its
columns and sweeps every message word of the code for parity, then pulses
``core_disp_unld_done``. A further ``unld_core_start`` before
``unld_core_release`` streams the columns again without a sweep (the unload
unit uses it to write a saved copy). The core becomes idle on
``unld_core_release``.

Copy reads can go to any buffer while the core decodes or unloads another
one, and they never wait. A load into the buffer being decoded, a copy read
of the buffer that the core is decoding or unloading, and a load and a copy
read of the same buffer in one cycle are dispatcher errors and are asserted
against. A copy read of a word with a channel parity error returns the lanes
of each bad 64-bit slice (32 lanes) as erased and logs a channel parity event
with the buffer and column in its address, two cycles after the read, on its
own event output. A copy event and a decode or unload event can then leave in
the same cycle.

``disp_core_kill`` ends whatever the core is doing: a decode, the wait for the
unload, the column stream and the message parity sweep. No done, unload-done
or fault pulse follows the kill, and ``core_disp_start_ready`` is high in the
cycle after the kill pulse, so a new job can start at once. Stale code store
responses of the killed decode are dropped by the layer sequencer.

Check pipeline timing
---------------------

The layer sequencer hands each entry to an issue register in
``crn_check_pipe``. While the entry waits there, its column hazard is looked
up in the column scoreboard a cycle ahead, with the scoreboard set and clear
of that cycle applied, and kept in a flop. The issue decision therefore starts
from flops, and the accumulator, channel and message reads of an issued entry
leave from the next stage's registers, one cycle after the issue. The unload
reads leave from registers too, and a sweep read is enabled by a compare of
the sweep's own address register.

Both rotators are ``crn_shift`` instances with ``STAGES = 1``. The down and
up barrels and the lane select take one cycle, and only the selected result
is registered. The forward rotation takes the checked column word of stage 3
to stage 4, where the lane arithmetic starts, and the row totals and the
layer buffer write follow in stage 5. The inverse rotation takes the new sums
from stage 3 of the second phase to stage 4, which writes the accumulators.

The stage controls of both phases are reset, and the accumulator word of a
fresh column is zeroed as it is registered. This keeps unknown values out of
the counters and flags of a netlist started from X. The RTL masks a stage
register that was never loaded with its valid, but the synthesized adder of
the second phase's ready count does not.

Without other stalls, a column at place a of one layer and place b of the
next costs no stall when b >= a + 10. This is the architecture's
column-order rule with T = 10, so a code ordered by the reference model's
column-order tool runs without column stalls. A message write that
finds the two-word write queue full while the port is busy with a first-phase
read holds the second phase for one cycle.

Code store request port
-----------------------

Each layer sequencer requests one pool word at a time. The code store answers
every granted request with one ``code_rsp_t`` in grant order, within 8 cycles
of the grant, and the sequencer accepts it unconditionally, so it requests only
while it has room for eight more entries. An entry with ``uncorrectable`` set
ends the job with ``code_ecc``. The layer sequencer keeps at least 16 entries
prefetched.

Load bus
--------

The load bus (``crn_load_bus``) carries one ``load_beat_t`` per cycle to one
core. Its sources are the line ingress (through the combiner when it is built),
memory frames and recovery copies.
Every source owns its destination buffer and column index, so the bus
arbitrates per beat. A copy beat is taken in the cycle it arrives, because the
copy read port of a core has no backpressure. Line and memory beats rotate in
the other cycles, so a source that has no data, such as a paused line frame,
never holds the bus. The granted beat is registered once and steered to its
core, which writes it in the next cycle.

Dispatcher
----------

``crn_dispatch`` wires the dispatcher units below around a table of channel
buffers, three per core (``CHAN_BUFS`` plus the spare ``CHAN_SPARE``). The
table (``crn_disp_bufs``) holds each buffer's state, job, code snapshot,
reorder index and retried flag, and every other unit reads it.
``crn_dispatch`` itself holds no logic, only these units and their wiring.

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``crn_disp_admit``
     - line requests and RX_MEM descriptors, code lookup, choice of core and
       buffer (idle cores first, then rotation, never the spare)
   * - ``crn_disp_bufs``
     - the buffer table, its state machine per buffer, and the free,
       copy-wait and copy-pending summaries that admission and copies read
   * - ``crn_disp_cores``
     - core starts, kills, watchdogs, fault counts, service state, unload
       kills and fault log events
   * - ``crn_disp_copy``
     - re-decode and move copies from the copy read port of one core to
       another core over the load bus
   * - ``crn_disp_records``
     - records of jobs that end in the dispatcher, and unload requests
   * - ``crn_mem_src``
     - memory frame reads for the load bus
   * - ``crn_load_bus``
     - load bus arbitration

.. list-table:: Buffer states
   :header-rows: 1

   * - state
     - meaning
   * - ``BUF_FREE``
     - no job
   * - ``BUF_LOADING``
     - a new line or memory frame is being loaded
   * - ``BUF_COPY_IN``
     - a copy is being written into the buffer
   * - ``BUF_LOADED``
     - loaded, waiting for its core
   * - ``BUF_DECODING``
     - the core decodes from this buffer
   * - ``BUF_UNLOAD_WAIT``, ``BUF_UNLOADING``
     - waiting for, and in, the unload
   * - ``BUF_COPY_WAIT``
     - the job faulted, or its core left service, and waits for a copy. A job
       that waits only because its core left service is ``BUF_LOADED`` again
       one cycle after the core returns
   * - ``BUF_COPY_OUT``
     - the buffer is the source of a running copy
   * - ``BUF_DONE``
     - the job's record is written or waits for the record port

A buffer returns to ``BUF_FREE`` on the ``rob_fill_done`` pulse of its
job's reorder index, and a copy source when its copy ends. A copy and its
source hold the same reorder index while the copy runs.

A core starts a loaded buffer when it is idle and in service, taking copied
jobs (``buf_first_q``) first, then the older of two loaded frames. A core
starts nothing in the cycle it reaches its fault limit or is removed by
CORE_CMD. Its faulted decode ends in the cycle the core turns idle, so without
this hold the frame in its other buffer would start on the leaving core.

Each core keeps a flag (``core_limit_next_q``) that is set when its next fault
reaches FAULT_LIMIT. The flag is computed from the fault count of the next
cycle and the register, so the hold is the flag and the fault pulse of the
done or unload port, with no compare on the way to the start. A write of
FAULT_LIMIT therefore reaches the compare one cycle after the register,
a cycle that the interface specification leaves open. A fault in the first
cycle that FAULT_LIMIT holds a new value is judged against the old value, and
every later fault against the new one. A core return changes neither the count
nor the flag, and a core that reaches its limit in the cycle that CORE_CMD
returns it stays out of service. The watchdog kill is left out of the hold,
because it only meets a running core, which is never ready for a start. It
still counts the fault and takes the core out of service.

The buffer and the job offered on ``disp_core_job`` are chosen from registers
only. The fault limit hold acts on ``disp_core_start_valid`` alone, and
``ring_aborting`` does not act on the start at all, so that neither input
reaches a port through the buffer choice. A loaded frame whose ring is
aborting can therefore start in the first cycle of the abort, or in the cycle
it turns loaded while the abort is in force. The abort kill stops that decode
in the next cycle, and the job completes ABORTED once. A loaded frame that
does not start is in ``BUF_DONE`` with ABORTED one cycle after the abort
reaches it, as before.

Each core keeps the ring of its running buffer one-hot
(``core_running_ring_q``), taken from the buffer's job at the start, so that
the abort kill of a decode and the kill of an unload see ``ring_aborting``
through an AND-OR. A buffer's job does not change while the buffer decodes or
unloads, so the copy equals the job's ring in both states.

The watchdog of each core (``crn_watchdog``) counts from the start, and on
expiry the core is killed and the job faults. It decides the expiry one cycle
ahead into a register, so that the compare with WATCHDOG stays off the paths
to the core kill and the core start. A write to WATCHDOG therefore reaches a
running decode one cycle later than the register itself. A decode that ends
with a parity fault, or a watchdog kill, puts the buffer in ``BUF_COPY_WAIT`` for its first fault
and in ``BUF_DONE`` with REPEAT_FAULT for its second.

The copy unit runs one copy at a time. It picks a waiting buffer in rotation,
then a target on another in-service core: an idle core first, then a free
normal buffer, then a free spare buffer when the copy is a re-decode. A copy
is a re-decode when its job has faulted (``buf_redecode``, the retried flag or
the fault that put the buffer in ``BUF_COPY_WAIT``), and a move of a job that
has not faulted takes a normal buffer only. With no other core in service it
ends the job with NO_CORE. The rotation steps past the picked buffer in every
cycle that the unit is free, whether the pick finds a target or not, so a
buffer whose target cores are full never holds back one that another core can
take. The step needs only the registered rotation and the pick, so it adds no
logic to the target search. A waiting buffer that keeps a target is picked
within 3 x NUM_CORES free cycles of the unit.

The copy reads column c of the source buffer in cycle t
(``copy_core_rd_valid``, ``copy_core_rd_buffer``, ``copy_core_rd_col``),
takes the word in cycle t + 2 (``core_copy_rd_word``) and puts it on the load
bus. A copy of n_b columns ends n_b + 3 cycles after it starts, and the target
buffer is ``BUF_LOADED`` one cycle later. While any buffer waits for a copy,
admission places no new frame. This includes a buffer whose ring aborts in
that cycle, which leaves ``BUF_COPY_WAIT`` in the next cycle, so that
``ring_aborting`` stays off the paths to ``disp_ring_pop`` and
``disp_rob_alloc``.

The spare rule keeps recovery free of deadlock for any set of cores in
service. A buffer of an in-service core waits for a copy only for a job that
faulted on that core, because a move returns to ``BUF_LOADED`` when its core
returns (``stay`` in ``crn_disp_bufs``). A job in the spare buffer of an
in-service core is a re-decode, so it is unloaded or completes with
REPEAT_FAULT, CODE_ECC_ERROR or ABORTED without another copy, and the spare
frees in bounded time. While any buffer waits for a copy, admission places
nothing, so once the set of cores in service stops changing, every buffer is
free or waits for a copy after a bounded time, and every spare of an
in-service core is free. Every waiting re-decode then has the spare of
another in-service core as a target, or completes NO_CORE when there is none.
Once no re-decode waits, every normal buffer of the in-service cores is free,
and every waiting move has a target too. Each job is copied at most once for
its fault and once for each removal of its core, so the copies end. An abort
only ends waiting jobs and frees buffers, so it never adds a wait.

The copy pick sees the abort of each buffer's ring through a register
(``buf_abort_q``), one cycle after ``ring_aborting``, so that the abort stays
off the pick and the copy start. A copy can therefore start in the first cycle
of an abort. That job is then being copied, and it completes ABORTED when its
copy ends, like every job whose copy runs when the abort reaches it. A waiting
buffer that the copy does not take is in ``BUF_DONE`` with ABORTED one cycle
after the abort reaches it, as before.

Admission loads its job register in every idle cycle, from the line request
or else from the memory ring that it would take, and holds it from the cycle
that a job is taken. The take of a memory ring depends on ``rob_free``, which
therefore reaches the data of that register but not the enable of its bits.

A job counts in its code's generation (``disp_code_job_start``) in the cycle
the lookup answers and admission takes the code snapshot, two cycles after
the job is taken. The count is not left to the placement, because a job can
wait there for a buffer through a whole commit of its code, and would then
count in a generation that is neither current nor previous. The snapshot
keeps generation zero for a job that is not counted. A job that ends in
admission after its count (ABORTED or NO_CORE while it waits for a buffer)
carries the counted generation in its record or in its answer to the
ingress, which writes the record, so the reorder buffer releases it once.

An unload that reports a parity fault, or whose ring aborts, is ended with a
kill. Each core has its own kill entry (``KILL_IDLE``, ``KILL_ASK``,
``KILL_SENT``), which records the buffer and whether the kill is for a fault.
The dispatcher offers the lowest asking core on ``disp_unld_kill`` with
``disp_unld_kill_core`` and ``disp_unld_kill_buffer``, and holds the offer
until ``unld_disp_kill_ready``. The buffer offered is the running buffer, or
the buffer of the entry when it is in ``KILL_ASK``, which is the buffer that
the entry records whenever the core asks. It is therefore chosen from
registers, and ``ring_aborting`` reaches that port only through the choice of
the core. A kill asked for in the cycle of a fault pulse
is offered in that cycle. The core reports a parity fault of the unload with
its done pulse at the end of a pass, in the output pass or in the save pass,
and the unload waits for that pulse in both passes, so the kill always comes
before the record. A second kill that meets one in flight waits in its own
core's entry and is offered next.

The unload answers with ``unld_disp_killed``, naming the core and buffer of the
job that ended without a record. The dispatcher then puts the buffer in
``BUF_COPY_WAIT`` for a first fault, or in ``BUF_DONE`` with REPEAT_FAULT or
ABORTED. A parity fault found together with an abort still counts against the
core. A sent entry returns to ``KILL_IDLE`` on that answer, or when its buffer
leaves ``BUF_UNLOADING`` because the unload had already handed over the job's
record. A buffer stays in ``BUF_UNLOADING`` until its record is filled into the
reorder buffer, so an abort in that time asks for a kill that the unload drops.

DMA clients
-----------

``crn_dma_rd`` serves ``RD_CLIENTS`` read clients, each with its own ARID
(``RD_DESC``, ``RD_FRAME``, ``RD_ARQ``, ``RD_PAYLOAD``). ``RD_ARQ`` belongs
to the combiner and is tied off when ``ENABLE_ARQ`` is 0. A client request is a
``dma_req_t`` (address, 32-byte beats). The engine splits it into bursts of at
most 16 beats that never cross 4 KB and issues a burst only when that client's
return buffer has room for every beat, so ``RREADY`` stays high. Data returns
to the client in order as ``dma_rd_data_t`` with ``last`` on the request's
last beat and ``error`` on every beat of a burst that had SLVERR or DECERR.
``error`` is also set on a beat whose return buffer word is uncorrectable, and
``ecc`` is set with it when the burst had neither SLVERR nor DECERR. A client
therefore tells a bus error (``error`` without ``ecc``) from a RAM error.
The ring manager fails a descriptor fetch on ``error`` alone. Every other
client keeps, beside its error flag, a flag of any beat with ``error`` and
without ``ecc`` in the same frame or payload, and completes the job
ECC_ERROR only when that flag is clear, so that a bus error anywhere in the
read ranks above a RAM error.

* The memory frame reader passes ``ecc`` on with its frame's load end, and
  the dispatcher completes the job ECC_ERROR instead of DMA_READ_ERROR.
* The combiner raises ``arq_ingr_ecc`` beside ``arq_ingr_error``, the
  ingress passes it on as ``ingr_disp_loaded_ecc``, and the dispatcher
  completes the line job ECC_ERROR in the same way.
* The encoder's packer and core carry the flag with each column
  (``pack_core_ecc``, ``core_out_ecc``). The egress cuts the frame on the
  first column with an error, as before, and gives ECC_ERROR when that
  column's flag is set. While it drains the job's remaining columns, a
  column with a bus error changes the status to DMA_READ_ERROR.

Both engines log the errors of their own buffers with source MEM_DMA (7).

The length, last flag and next address of each client's next burst are
registered a cycle before the burst can be granted, in both engines. A
client's first burst can therefore be granted two cycles after its request is
taken, and a client is granted at most every second cycle. Bursts of 16 beats
hold the data channel far longer than that.

The plan holds the page offset after the burst and the carry out of it, but
not the page number. Each client also keeps a register of its split page plus
one, loaded every cycle. At the grant the split address takes that register as
its page when the carry is set, and its own page otherwise. The register
follows the split address a cycle late, and it is current at every grant
because a plan is only valid after the split state held still for a cycle. The
page increment therefore lies neither behind the burst length nor on the
request input. No cycle was added, and the bursts, their order and their
timing are the same as when the plan selected the page itself.

Each client has its own return buffer, a ``crn_ram_1r1w`` of one 288-bit
word per beat (256 data bits and eight SECDED check bits per 64-bit slice).
A beat leaves the buffer only after the last beat of its burst has arrived,
so that every beat carries its burst's error. Buffer space is the client's
credit. It is taken for the whole burst at issue and returned one beat at a
time as beats are read out, so a client can have at most its buffer depth
in beats in flight, in at most 16 bursts, and all clients together have at
most 32 bursts in flight. A corrected or uncorrectable buffer word is logged
with the buffer entry in address bits [7:0] and the client in bits [9:8].

.. list-table:: Return buffers
   :header-rows: 1

   * - client
     - depth (beats)
     - bits
     - ASAP7 macros
   * - ``RD_DESC``
     - 64
     - 18,432
     - 5 x ``fakeregfile_64x64``
   * - ``RD_FRAME``
     - 128
     - 36,864
     - 5 x ``fakeregfile_128x64``
   * - ``RD_ARQ``
     - 256
     - 73,728
     - 10 x ``fakeregfile_128x64``
   * - ``RD_PAYLOAD``
     - 64
     - 18,432
     - 5 x ``fakeregfile_64x64``

When ``ENABLE_ARQ`` is 0, ``crn_top`` gives the tied-off ``RD_ARQ`` client
a 64-beat buffer. The depths are sized for a read latency L of 200 cycles. A client that takes
R beats a cycle needs about 16 + R x (L + 26) beats to keep its reads going,
where 26 cycles cover the burst itself and the pipeline. The ARQ combiner
takes half a beat per cycle at Z = 256 (see ARQ combiner below). A memory
frame of the use case 1 code is 256 beats, and four cores at ten iterations
need one about every 1,250 cycles, which is 0.2 beats a cycle. A 64-beat
buffer moves 64 beats per round trip of about L + 26 cycles, so it keeps up
only while L stays below about 300 cycles. With 128 beats the frame client
moves about half a beat a cycle at L = 200, and the four frame loads of one
decode period take less than half of it.

First copies (``RD_ARQ``) go ahead of the other reads. The combiner requests
a whole first copy at the start of its frame (2 x n_b beats, 16 bursts at
n_b = 128) and takes half a beat a cycle from the first beat on. The L + 16
rule of the interface counts the latency L of the first burst only, so to
keep the line from waiting later, every later burst must follow within the
32 cycles the combiner needs for the 16 beats before it: at most 16 beats of
other clients fit between two first-copy bursts on the read data channel, in
whatever order the memory serves the IDs. The engine keeps to that with these rules, checked by
``crn_dma_rd_chk``:

* A first-copy burst that is ready (credit and a burst entry there) wins the
  address arbitration, and no frame burst is granted while one is ready. Its
  addresses go out every second cycle, ahead of queued frame bursts, and
  descriptor and payload bursts take the cycles between them.
* ``PRIO_RESERVE`` read slots, as many as the ``RD_ARQ`` buffer holds whole
  bursts (16 of the 32), are kept for first copies, and the other clients
  share the rest. A first copy never waits for a slot, and at most 16
  bursts of other clients (256 beats) can be ahead of it.
* While a first copy is in flight, from its request until the last beat of
  its last burst, the frame client may have one burst in flight
  (``FRAME_CAP_PRIO``), so at most one 16-beat frame burst can come between
  two first-copy bursts. Otherwise it may have ``FRAME_CAP`` = 8, what its
  buffer holds in whole bursts.

Descriptor reads (two beats) and payload reads are not capped. Frame bursts
granted before a first copy fall due before its first burst, so a memory that
serves due bursts in address order returns them first, inside L. The cost
is the frame client's rate beside a first copy, one burst per round trip or
16 / (L + 26) beats a cycle, about 0.07 at L = 200. With combined frames back
to back the frame client still gets about 0.28 beats a cycle, because each
first copy is in flight for only about 450 of every 730 cycles. In
``arq_shared_reads`` the worst first-copy burst latency fell from 650 to 431
cycles, and the memory frames run at 12.30 Gb/s beside combined frames against
13.52 Gb/s beside the same frames without combine (seed 1). When
``ENABLE_ARQ`` is 0 the tied-off client's 64-beat buffer keeps 4 slots.

.. list-table:: Read client ports (arrays indexed by client)
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``cl_dma_rd_req_valid``, ``dma_cl_rd_req_ready``, ``cl_dma_rd_req``
     - in, out, in
     - request
   * - ``dma_cl_rd_valid``, ``cl_dma_rd_ready``, ``dma_cl_rd_data``
     - out, in, out
     - returned beats

``crn_dma_wr`` serves ``WR_CLIENTS`` write clients (``WR_DATA`` for output and
saved copies, ``WR_CPL`` for completion entries). Every beat is 32 bytes with
all strobes set. A client sends a request and then exactly its beats. Each
request gets one response, in request order per client, after the B response
of its last burst, with ``error`` set if any burst had SLVERR or DECERR.

.. list-table:: Write client ports (arrays indexed by client)
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``cl_dma_wr_req_valid``, ``dma_cl_wr_req_ready``, ``cl_dma_wr_req``
     - in, out, in
     - request
   * - ``cl_dma_wr_valid``, ``dma_cl_wr_ready``, ``cl_dma_wr_data``
     - in, out, in
     - 256-bit beats
   * - ``dma_cl_wr_rsp_valid``, ``dma_cl_wr_rsp_error``
     - out, out
     - one pulse per request

Unload unit
-----------

``crn_unload`` takes one ``unld_job_t`` at a time from the dispatcher, starts
the core's column stream, packs the output beats and writes them through
``WR_DATA``, optionally writes a saved copy in a second pass, and writes the
completion record into the reorder buffer. It then releases the core with
``unld_core_release`` and pulses ``unld_disp_done``. An empty output (every
information bit shortened, no CRC, information only) is not requested from
the write client.

``crn_unload`` holds only its units and the wiring between them.

.. list-table::
   :header-rows: 1

   * - instance
     - module
     - contents
   * - ``u_ctrl``
     - ``crn_unload_ctrl``
     - job registers and lengths, the pass state machine, the core and kill
       handshakes, the merge into output beats, the queue's beat count, write
       register and SECDED encoders, the write requests and responses, and the
       completion record
   * - ``u_pack``
     - ``crn_unload_pack``
     - the six-stage pipeline that clips, shifts and counts each column
   * - ``u_crc``
     - ``crn_crc32``
     - the CRC of the payload beats
   * - ``u_queue``
     - ``crn_unload_queue``
     - the queue's pointers, SECDED decoders, prefetch stage and fault event
   * - ``u_out_ram``
     - ``crn_ram_1r1w``
     - the output queue words, 16 by 288 bits

The output queue holds 16 beats. Each beat is registered in the control unit
and written to ``u_out_ram`` in the next cycle, with eight check bits for each
64-bit slice, so the RAM maps to macros. The RAM's write data comes from that
register through the encoders, and ``crn_unload_queue`` drives only the RAM's
enables and addresses. A two-entry output stage in front of ``unld_dma_wr_valid`` and
``unld_dma_wr_data`` hides the RAM's read latency. A read is issued while the
stage will have a free entry when the word arrives, counting the read in
flight and the beat taken in the same cycle, so the write client gets one
beat per cycle while ``dma_unld_wr_ready`` is high. The control counts a beat
from the cycle it is made until the queue reports it taken by the write
client, and takes a column only while the queue has room for every beat the
packing pipeline still owes. A beat reaches the write client four cycles after
it is made.

Each word read from the queue is corrected slice by slice in the cycle it
leaves the RAM. A single error is corrected and a double error is passed on
uncorrected, and the job's status becomes ECC_ERROR. Either raises one fault
event with source 6 (``MEM_STAGE`` in ``crn_pkg``), the job's ring and
descriptor index, and the queue entry as the address. The event waits in a
one-entry register for ``log_unld_ready``, and a second event that finds it
full is counted as lost on ``unld_log_lost``.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``unld_log_valid``, ``unld_log_event``
     - out
     - queue ECC event (``fault_event_t``), held until ``log_unld_ready``
   * - ``log_unld_ready``
     - in
     - the fault log takes the event
   * - ``unld_log_lost``
     - out
     - pulse, an event was dropped

The dispatcher ends the job being unloaded with a kill when its ring is
aborted or when the core reports a parity fault of the unload.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``disp_unld_kill``
     - in
     - kill offered, held until taken
   * - ``disp_unld_kill_core``, ``disp_unld_kill_buffer``
     - in
     - core and channel buffer of the job to end
   * - ``unld_disp_kill_ready``
     - out
     - high out of reset, every kill is taken in the cycle it is offered
   * - ``unld_disp_killed``
     - out
     - pulse, the killed job has ended and the unit is idle
   * - ``unld_disp_killed_core``, ``unld_disp_killed_buffer``
     - out
     - core and channel buffer of the killed job

The unload job (``unld_job_t``) carries the channel buffer of the job beside
its core. A kill ends the current job only if it names that core and buffer,
from the cycle the job is accepted until the cycle before its record is taken.
Any other kill is taken and dropped, and so is a kill in the cycle the record
is taken or while the unit is idle, and the job ends with ``unld_disp_done``
as usual. The unit registers a kill that ends the job and acts on it in the
next cycle, so that ``unld_core_ready`` leaves registers only and the ring
abort behind the kill does not reach the cores. A column taken in the cycle
of the offer enters the packing pipeline as usual. In the cycle that the
unit acts, ``unld_core_ready`` is low, no further column enters the pipeline,
and ``unld_rob_valid`` is low, so a kill offered in the cycle before the record
would be taken still ends the job. Columns already in the pipeline drain into
the output queue.
The core holds an offered column until it is taken and ends its pass only
after its last column, so from the next cycle the unit takes the rest of the
pass and drops it, and waits for the core's done pulse.
Every write request already issued, including one still waiting for
``dma_unld_wr_req_ready``, gets exactly its beats, the missing ones as zero
beats, and the unit waits for every write response. It then releases the core
and pulses ``unld_disp_killed`` in the same cycle, writes no record, and is
ready for the next job in the following cycle. A write error seen after a
kill is discarded. The time from the kill to ``unld_disp_killed`` is bounded by
the core's remaining columns and message sweep and by the write path, at most
the beats still owed (up to 2 n_b plus the output beats) plus the write
response latency. The core is released only after its done pulse, with no
column offered.

Control and rings
-----------------

The ring manager fetches descriptors through ``RD_DESC`` and holds up to two
per ring. It offers the oldest as ``ring_desc_valid[r]`` with
``ring_desc_job[r]`` (a ``job_t`` whose ``slot`` is not yet filled) and pops it
on ``desc_ring_pop[r]``. Popping consumes the descriptor and moves the
consumer index. It also drives ``ring_type[r]``, ``ring_accepting[r]`` (running
and not aborting) and ``ring_aborting[r]``. The aborting flag is a register
loaded from the next ring state (STOPPING or ERROR) and abort flag, so it
changes in the same cycle as the ring state and every consumer sees a flop.
An abort in progress thus stays in force when an error follows it.
``ring_desc_posted[r]`` is high while the ring runs and PRODUCER differs from
CONSUMER. A line frame that
finds ``ring_desc_posted`` high and ``ring_desc_valid`` low waits in the
ingress state ``IN_FETCH`` with ``rx_tready`` low, and is judged again once
the descriptor arrives or the ring stops accepting.

A fetch is granted in rotation among running rings that have a posted
descriptor not yet fetched and room in their two-entry buffer. The request is
formed over three cycles, and up to eight fetches can be outstanding. An empty
buffer fetches two descriptors in one burst when they are contiguous in the
ring. After a pop the ring refills one descriptor, so a
line stream whose frames are at least L + 40 beats long, for an AXI read
latency of L cycles, never waits on a fetch. Use case 1 frames are about 500
beats long. The ingress checker prints the number of frames that waited and
the longest wait at the end of every top-level test, and ``uc1_throughput``
reports none.

The reorder buffer offers records to the completion queues as
``rob_cq_valid`` with ``rob_cq_ring``, ``rob_cq_rec`` and ``rob_cq_first``
(the record's first offer), accepted by ``cq_rob_ready``. It only offers a
ring whose ``cq_rob_room[r]`` is set. A taken offer only moves the ring's
offer pointer (``issue_slot_q``). The record stays in the buffer until the
completion queue pulses ``cq_rob_commit[r]``, one cycle after the entry's
OKAY B response and together with the CQ_TAIL step, and only that frees the
ring's oldest entry. ``rob_ring_empty[r]`` tells the ring manager that every
job of the ring has its entry written.

A completion write error sets the ring's ``failed_q`` in the completion
queue, seen by the reorder buffer as ``cq_rob_rewind[r]`` and by the ring
manager as ``cq_ring_held[r]``. While it is set the ring's room is clear, a
record of the ring that is still offered is taken and not written, one in
stage 1 is dropped, and the responses of the ring's writes still in flight
move neither CQ_TAIL nor a commit. None of these records is lost, because
each is still in the reorder buffer. Once no record of the ring is in the
buffer's read and offer registers, the offer pointer goes back to the oldest
uncommitted record (``issued_count_q`` cleared). ``rob_ring_settled[r]``, a
register, is set when every job of the ring has its record filled and none
is offered or in flight. The ring manager moves the ring from ERROR to
STOPPED when the ring's reorder entries are empty, or when it is held and
settled, and in both cases no completion write of the ring is pending.
``failed_q`` clears in STOPPED, and the write index starts from CQ_TAIL at
the enable as always, so the held records are written first.

The reorder buffer counts, per ring, the records offered since the last
rewind and not committed (``issued_count_q``) and those offered at least
once (``offered_count_q``). An offer is a first offer when the two are
equal. The code generation is released and the statistics count a record on
its first offer only, so a record written again after a rewind is released
and counted once. A corrected or uncorrectable record logs its event on each
read, so one offered again after a rewind logs again.

Every filler writes the generation of the job's code snapshot into its
record, also for a receive job that is not decoded, because the code snapshot
is released by that field. The reorder buffer stores a receive flag in the
first pad bit of the record word, set for every filler except the encoder
(parameter ``RX_FILLERS``). On retirement it clears iterations, generation,
converged, both CRC bits, core, retried, unsatisfied checks, corrected bits,
erasures and bytes written of a receive record whose status is from
LENGTH_ERROR to CORE_FAULT, except DMA_WRITE_ERROR, and of a readable
ECC_ERROR record with no iterations, which is a frame that failed to load.
Every decode runs at least one iteration, so an ECC_ERROR record from the
unload keeps its fields. The release still takes the generation read from the
RAM.

Each ring offers in descriptor order, so the reorder buffer keeps the
descriptor index of each ring's next offer in flops (``issue_index_q``, 16
bits per ring). Every fill sets it to the filled record's index less the
slot's distance from the offer pointer, every taken offer adds one, and a
rewind takes off the records offered and not committed. The record at the
offer pointer is always filled before it is read, so the value is set by
then. A record read
with an uncorrectable slice that holds the index retires with this index, and
its fault log event names it too. The event is registered before the log
queue, to keep the record correction off the queue's lost count
(``rob_log_lost``).

One record is in flight at a time. An offer reads the record word at the
ring's offer pointer in the cycle it is chosen. In the next cycle the check bits of every slice are
recomputed from the word as read, and the word, its syndrome and the clear
flag of an undecoded receive record (``out_clear_q``) are loaded into the
offer register. A clean record is offered from there, two cycles after its
read was issued. A record with a syndrome that is not zero stays one more
cycle (``fix_valid_q``), in which it is corrected and masked from the
registered syndrome and its event is registered, so that it is offered three
cycles after its read, in the same cycle as its event enters the queue. This
keeps the correction off the RAM read path. The decode fields of a clean
record are cleared at the output of the offer register, because its raw word
must stay whole until its syndrome is known. With a completion queue that
takes every offer at once, clean records retire every three cycles, as before,
and corrected records every four. The interface specification gives no
retirement latency, and no bound or order of it changes.

Code table
----------

The dispatcher looks up ``disp_code_lookup_id`` and gets ``code_disp_valid``
and ``code_disp_params`` (a ``code_params_t`` of the current generation) one
cycle later. It pulses ``disp_code_job_start`` with the id and generation when
a job takes the snapshot, and the reorder buffer pulses ``rob_code_job_done``
with the same when the job retires. The table keeps a count of jobs in flight
for the current and the previous generation of each code.

A good check installs the code in the cycle in which the validator's
``chk_tbl_done`` is high, and ``code_regs_done`` pulses in the next cycle.
Starts and completions of the current generation in the install cycle are
counted into its count before that count becomes the previous generation's,
so job traffic never delays the install. A start that carries the previous
generation in that cycle refuses the install with busy, and an invalidate in
the same way, because the shift would drop that job's count. The refusal is
matched from the start's code and generation first, and the start pulse gates
it last. ``code_regs_busy`` stays high through the install cycle, and a lookup
answers the new generation from the cycle after the ``code_regs_done`` pulse.

The encoder has a second, identical port (``enc_code_lookup_id``,
``code_enc_valid``, ``code_enc_params``, ``enc_code_job_start``,
``enc_code_job_id``, ``enc_code_job_gen``). Both start pulses can come in the
same cycle and both are counted. The reorder buffer releases the generation of
every record whose generation field is not zero, so a TX record carries the
generation exactly when its job pulsed ``enc_code_job_start``.

Register side
-------------

The register block talks to the rest of the design through these signals.
A pool window access holds ``apb_pready`` low until the code store answers.
``regs_pool_req_valid`` is still high in the cycle of the answer and must be
low for at least one cycle between accesses. A ring's CONTROL write holds
``apb_pready`` low for one more cycle, until the ring manager has taken the
write, so an abort is in force (``ring_aborting`` high) in the cycle its
write completes. The abort rules of the specification count from that cycle.

.. list-table::
   :header-rows: 1

   * - signals
     - meaning
   * - ``regs_code_stage`` (``code_params_t``), ``regs_code_commit``,
       ``regs_code_invalidate``
     - staging registers, commit and invalidate pulses for code CODE_SEL
   * - ``code_regs_busy``, ``code_regs_result`` (``check_result_e``),
       ``code_regs_entry`` (10 bits), ``code_regs_done``
     - validation running, last result, entry index, pulse at the end of a
       commit
   * - ``code_regs_valid`` (16 bits), ``code_regs_info`` (32 bits)
     - CODE_VALID, and CODE_INFO for the code on ``regs_code_sel``
   * - ``regs_pool_req_valid``, ``regs_pool_req_write``,
       ``regs_pool_req_addr`` (14 bits), ``regs_pool_req_wdata`` (26 bits)
     - one pool window access, held until answered
   * - ``pool_regs_rsp_valid``, ``pool_regs_rsp_rdata``,
       ``pool_regs_rsp_refused``, ``pool_regs_rsp_corrected``,
       ``pool_regs_rsp_uncorrectable``, ``pool_regs_corrected_count``
     - the answer, pulse with data and flags, and the POOL_STATUS count
   * - ``regs_disp_core_return``, ``regs_disp_core_remove`` (4 bits each)
     - CORE_CMD pulses
   * - ``disp_regs_in_service``, ``disp_regs_busy`` (4 bits each),
       ``disp_regs_fault_counts`` (32 bits), ``disp_regs_core_left``
     - CORE_STATUS and CORE_FAULTS, pulse when a core leaves service
   * - ``regs_disp_fault_limit`` (8 bits), ``regs_disp_watchdog`` (24 bits)
     - FAULT_LIMIT and WATCHDOG
   * - ``ingr_regs_drop`` (8 bits)
     - pulse per ring when a line frame is dropped
   * - ``log_src_valid``, ``log_src_event`` (arrays of ``fault_event_t``)
     - fault events from the cores, the code store, the dispatcher, the DMA
       engine, the reorder buffer and the unload, each held until
       ``log_src_ready``

The ring manager also takes ``rob_ring_empty``, ``rob_ring_settled`` and
``rob_ring_count`` (6 bits per ring) from the reorder buffer, and the
completion queue unit reports an AXI error on a completion write to the ring
manager, which moves the ring to ERROR.

Receive path
------------

The ingress asks the dispatcher for a frame with ``ingr_disp_req_valid`` and
``ingr_disp_req_job``, held until answered. The dispatcher answers with a
one-cycle ``disp_ingr_rsp_valid`` that carries the status, the code snapshot
and the chosen core and buffer. The ingress keeps the snapshot's generation,
which is zero for a frame that was not counted, for any record it writes
itself. It then loads the frame through its own load bus source and pulses
``ingr_disp_loaded`` at the end. The dispatcher
reports ``disp_ingr_in_service`` for the acceptance check.

A new frame is judged on every ring at once, and a one-hot copy of its ring
picks the pop, the reorder entry and the drop pulse. ``rx_tready`` is decoded
from flops only: the ingress state, the flag of the last beat taken, the
registered abort of the frame's ring and the gearbox's skid register. The
gearbox takes a beat whenever its skid register is empty. The beat goes
straight into the beat register when that register is free in the same
cycle, and into the skid register otherwise. No cycle is added, and a stall
of the column walk reaches ``rx_tready`` one cycle later.

Two choices follow from the registered inputs. The frame sees
``ring_aborting`` one cycle after it rises, so one more beat can be taken
into the gearbox before the frame is drained. The gearbox and the combiner
are flushed in the cycle after the length error or the abort is seen, while
the ingress state moves at once. A flushed frame cannot finish its last
column in that cycle, because its last beat never reaches the gearbox.

Jobs are created through per-creator, per-ring ``creator_rob_alloc`` pulses
(0 ingress, 1 dispatcher), and the reorder buffer returns ``rob_tail_slot``
and ``rob_free`` for every ring. Records are filled through an arbitrated
port with fillers 0 unload, 1 dispatcher and 2 ingress. ``rob_fill_done`` and
``rob_fill_index`` pulse one cycle after a record is accepted, and that pulse
frees the job's channel buffer. The fault log sources are, in order, the
dispatcher, one per core, the code store, the DMA read engine, the DMA write
engine, the reorder buffer and the unload.

A core's two event outputs have no ready. The top places a ``crn_log_hold``
queue of four events in front of each core's log source, with two inputs
(``INPUTS``) taken in order, decode or unload first, then copy. The queue
counts the events it cannot hold on ``hold_log_lost``. The reorder buffer has
its own one-input ``crn_log_hold`` of four events and reports its losses on
``rob_log_lost``, so its retirement never waits for the log. The code store
counts every entry of a pool word that finds its queue full. Each log source
has a ``log_src_lost`` count (4 bits) of events it dropped in the cycle. The fault
log adds these counts, one cycle later, into the 16-bit saturating count read
in LOG_STATUS[31:16]. The DMA read engine reports the buffer errors of other
clients that meet a logged one, and the DMA write engine reports a staging
error that meets a pending one.

The core leaves the ring and descriptor index of its events at zero. The top
fills them in the cycle that the event leaves the core. A decode or unload
event takes them from the dispatcher's buffer table (``disp_log_ring``,
``disp_log_desc_index``) at the buffer named in the event's address. It leaves
while its buffer still holds the job, because a stopped decode sends no
further event and the buffer of a job that has reached its unload is freed
only after the job's record is written. A copy event leaves the core on an
output of its own two cycles after its read, and takes the name that the
dispatcher keeps from the start of the copy (``disp_log_copy_ring``,
``disp_log_copy_desc_index``), since one copy runs at a time. The name does
not depend on when the source buffer takes a new frame after the copy ends.

ARQ combiner
------------

``crn_arq_combine`` sits between the gearbox output of ``crn_ingress`` and
the ingress load bus source. When ``ENABLE_ARQ`` is 0 it is left out, the
gearbox drives the load bus directly and ``RD_ARQ`` is tied off.

.. list-table:: Combiner ports
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``ingr_arq_start``
     - in
     - logic
     - pulse with the gearbox start, for every admitted line frame
   * - ``ingr_arq_combine``, ``ingr_arq_addr``
     - in
     - logic, ``[AXI_ADDR_W-1:0]``
     - with the start, combine set and ``addr_in``
   * - ``ingr_arq_code``
     - in
     - ``code_params_t``
     - with the start, Z and n_b of the frame
   * - ``ingr_arq_flush``
     - in
     - logic
     - pulse with the gearbox flush (abort or length error)
   * - ``arq_ingr_idle``
     - out
     - logic
     - no merged column word is held
   * - ``arq_ingr_error``
     - out
     - logic
     - a first-copy beat of the current frame had a read error, held until
       the next start
   * - ``arq_ingr_ecc``
     - out
     - logic
     - with ``arq_ingr_error``, every read error of the frame was an
       uncorrectable return buffer word, with no SLVERR or DECERR
   * - ``derate_arq_valid``, ``arq_derate_ready``, ``derate_arq_beat``
     - in, out, in
     - logic, logic, ``load_beat_t``
     - column words from the gearbox
   * - ``arq_load_valid``, ``load_arq_ready``, ``arq_load_beat``
     - out, in, out
     - logic, logic, ``load_beat_t``
     - column words to the load bus
   * - ``arq_dma_rd_req_valid``, ``dma_arq_rd_req_ready``, ``arq_dma_rd_req``
     - out, in, out
     - logic, logic, ``dma_req_t``
     - first-copy request on ``RD_ARQ``
   * - ``dma_arq_rd_valid``, ``arq_dma_rd_ready``, ``dma_arq_rd_data``
     - in, out, in
     - logic, logic, ``dma_rd_data_t``
     - first-copy beats

A frame without combine passes through without a register. For a combined
frame the combiner requests all 2 x n_b beats of the first copy in one
``RD_ARQ`` request at the start, while the gearbox runs its setup. Returned
beats alternate between hard bits and erasure flags. The hard beat waits in a
holding register and the erasure beat completes the first-copy word, so one
word is ready every two cycles. A gearbox column is merged with that word in
the cycle it is taken and leaves through an output register, so the gearbox
stalls until its first copy is there. The merge is lane by lane:
erase = (line erase and first erase) or (neither erased and the hard bits
differ), hard = the first-copy bit where only the line is erased, otherwise
the line bit, both masked to lanes below Z.

The ingress reports the frame loaded only when the gearbox and the combiner
are both idle, and it raises ``ingr_disp_loaded_error`` with
``ingr_disp_loaded`` when ``arq_ingr_error`` is set, so that the dispatcher
completes the job with DMA_READ_ERROR. When ``arq_ingr_ecc`` is set as well,
it also raises ``ingr_disp_loaded_ecc`` and the job completes with
ECC_ERROR instead. Either way the frame is not decoded, and its line beats up
to TLAST have been taken.

A flush clears the holding and output registers and turns every beat of the
flushed frame that has not arrived yet into a discard count. Returned beats
are taken and dropped while the count is above zero. The read engine returns
one client's data in order, so discarded beats always come before the next
frame's. A request that the engine has not taken yet is still held and
issued, and its beats are added to the count when it is taken. A second
request can wait behind it. If that one is flushed too it is overwritten by
the next frame's request, because it was never offered. A frame without
combine has no request of its own, so its flush adds nothing, and an earlier
frame's flushed request that the engine takes in the same cycle is counted
as usual.

The combiner reads ahead into the return buffer of ``RD_ARQ`` in the read
engine, which holds 256 beats. With Z = 256 the line delivers 64 bits a cycle,
which is one column every four cycles, and every column takes two 256-bit
beats of first copy, so the combiner uses half a beat per cycle. The engine
reserves space for a whole burst when it issues the burst, and the beats leave
the buffer only after the burst's last beat has arrived. To hold line rate,
the buffer must therefore cover half a beat for every cycle of a burst's round
trip (the read latency L, 16 cycles for the burst and about 10 cycles of
pipeline) plus one more burst of 16 beats. For L = 200 that is
16 + (200 + 26) / 2 = 129 beats. With 128 beats the ``arq_rate`` test held
line rate up to L = 210 and lost it from L = 220 on, which leaves no room for
other clients' beats on the read data channel. The buffer has 256 beats
instead, which is 128 column words and so the whole first copy of the largest
frame (n_b = 128). A frame's first copy is then issued at its start, and
the next frame's reads go out as the current frame's beats leave the buffer.
While the first column waits for its first-copy word, the gearbox holds it
in its output register and the next column's four beats in its pipeline
stages and skid register, so at Z = 256 the line is held from the frame's
ninth beat, the first of its third column. When the first copy starts less
than 16 beats below a 4 KB boundary, its first burst ends there with fewer
than 16 beats, so the line can wait a second time, a few columns in, for the
last beat of the next burst.

``crn_arq_combine_chk`` checks that held words and requests are stable until
taken, that no beat arrives for a frame that expects none, that a column is
merged only with its first copy and that the discard count cannot wrap.

Statistics
----------

The statistics unit (``crn_stats``) holds its 72 counters in flops, with one
``crn_stats_counter`` per counter. A RAM does not fit because any subset of
the counters can count in one cycle: the completion queue retires one record,
and every ring can drop a line frame and every core can finish or fault in the
same cycle. Each counter adds its low 24 bits in the event cycle and the high
24 bits, with the carry, one cycle later, because a 48-bit carry chain does not
fit one cycle at the slow corner. STATS_SNAP copies the low halves in the pulse
cycle and the high halves one cycle later, so both halves hold exactly the
events up to the pulse cycle. That is how the sums (counters 5 to 7) count.
A counter of single events (every other counter) registers its event instead,
because the events arrive late in their cycle, from the completion queue's
handshake, the ingress and the dispatcher's watchdog compare, and an event
that steps a counter in its own cycle runs through the carry chain of the low
half. It counts the event one cycle later, steps its high half in the same
cycle as the low half when the low half is all ones, and copies both halves
one cycle after the pulse, so its snapshot also holds exactly the events up
to the pulse cycle. The all-ones test is a flag register (``low_full_q``)
that is set when the low half steps from 2^24 - 2 and cleared on its next
step. The high half and its snapshot then wait on that flag and the pending
event, both registers, instead of on a 24-bit compare ahead of the high
half's incrementer. The selected snapshot is registered before it reaches the
register read multiplexer, and every counter's snapshot is complete two
cycles after the pulse.

.. list-table::
   :header-rows: 1

   * - signal
     - meaning
   * - ``rob_stats_valid``, ``rob_stats_ring``, ``rob_stats_rec``
     - a completion record accepted for writing (``rob_cq_valid`` and
       ``cq_rob_ready`` on the record's first offer, ``rob_cq_first``)
   * - ``ingr_stats_drop`` (8 bits)
     - ``ingr_regs_drop``
   * - ``core_stats_done`` (per core)
     - ``core_disp_done_valid`` without ``fault`` in the result
   * - ``disp_stats_fault`` (per core)
     - the dispatcher's core fault event, the one that increments
       CORE_FAULTS
   * - ``regs_stats_snap``, ``regs_stats_sel`` (8 bits)
     - STATS_SNAP pulse in the cycle the write completes, STATS_SEL
   * - ``stats_regs_value`` (48 bits)
     - snapshot of the selected counter, 0 for an empty selection

With ``ENABLE_STATS`` = 0 the top leaves ``crn_stats`` out and ties
``stats_regs_value`` to 0.

Encoder
-------

``crn_encoder`` holds the transmit path and is present when the build sets
``ENABLE_ENCODER`` to 1. Otherwise ``crn_tx_reject`` takes the same ring and
reorder buffer ports and completes every TX job BAD_DESCRIPTOR or UNSUPPORTED,
the code store port and the ``RD_PAYLOAD`` client are tied off, and the egress
stays idle.

.. list-table:: Encoder units
   :header-rows: 1

   * - module
     - work
   * - ``crn_enc_in``
     - picks TX rings in rotation, pops the descriptor and allocates its
       reorder entry, looks up the code, picks a table bank and starts a
       build when needed, requests the payload through ``RD_PAYLOAD`` in one
       request, and hands the job to the packer and the egress
   * - ``crn_enc_pack``
     - job queue of four, payload beats with CRC-32 (``crn_crc32``) and
       shortened zeros, and Z-bit information columns for the core
   * - ``crn_enc_table``
     - column-ordered copies of four codes in eight 128-word slot RAMs
       (``crn_ram_1r1w``, one word per column with a 13-bit field per
       bank), a fill count per bank and column, and the build from the code
       pool
   * - ``crn_enc_core``
     - row sums, eight rotators, a parity set with its own rotator for
       P^x p_0, the parity chain, and the choice of the columns that are sent
   * - ``crn_enc_out``
     - job queue of four, 64-bit gearbox, egress queue, abort and error
       cuts, and a completion queue of two records

Besides its ring, reorder buffer, code table, pool, payload and egress ports,
``crn_encoder`` takes the register side's commit and invalidate pulses
(``regs_code_commit``, ``regs_code_invalidate`` and ``regs_code_sel``), which
it uses only to drop its tables of that code.

.. list-table:: ``crn_enc_core`` ports
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``in_core_valid``, ``core_in_ready``
     - in, out
     - logic
     - one information column per transfer, columns 0 to k_b - 1 of a job
       in order
   * - ``in_core_geom``
     - in
     - ``enc_geom_t``
     - Z, k_b, m_b, r and x of the job, the sent limits of its information
       and parity parts, and whether any parity position is sent, held for
       every column of the job
   * - ``in_core_col``, ``in_core_error``
     - in
     - ``[LANES-1:0]``, logic
     - the column, lanes at or above Z zero, and a payload read error
   * - ``in_core_ecc``
     - in
     - logic
     - with ``in_core_error``, every payload read error so far was an
       uncorrectable return buffer word
   * - ``core_tbl_rd_en``, ``core_tbl_rd_col``
     - out
     - logic, ``[COL_W-1:0]``
     - table read, issued with every accepted column
   * - ``tbl_core_slots``
     - in
     - ``enc_slot_t [8]``
     - the column's circulants (valid, block row, shift), one cycle after
       the read
   * - ``core_out_valid``, ``out_core_ready``
     - out, in
     - logic
     - one sent codeword column per transfer, in codeword order
   * - ``core_out_col``, ``core_out_keep``
     - out
     - ``[LANES-1:0]``, ``[Z_W-1:0]``
     - the column and the number of its leading lanes that are sent, never 0
   * - ``core_out_last``, ``core_out_error``
     - out
     - logic, logic
     - last sent column of the job, and the error flag, which is set from
       the first column with ``in_core_error`` to the end of the job
   * - ``core_out_ecc``
     - out
     - logic
     - with ``core_out_error``, no column of the job so far had
       ``in_core_error`` without ``in_core_ecc``

Information columns are accepted one per cycle. In the same cycle the table
read is issued, and one cycle later the column enters rotator k for each valid
slot k with that slot's shift. The rotators are ``crn_shift`` instances with
two register stages. Their outputs are added into the 32 row sums and into a
running sum of all rows, which is p_0. The row sums are flops because up to
eight of them change in one cycle. The first column of a job replaces the sums
instead of adding to them.

When the last information column of a job leaves the rotators, the row sums
and p_0 are copied into a parity set, so the next job's first column can be
accepted in the next cycle. The parity set has its own ``crn_shift`` for
P^x p_0, which is known three cycles after the copy. The chain then produces
p_0, p_1 = lambda_0 + P^x p_0 and p_(i+1) = lambda_i + p_i, plus p_0 when
i = r, one column per cycle. The bound checker asserts that the last row
closes, lambda_(m_b-1) + P^x p_0 + p_(m_b-1) = 0, on every job, and that
parity lanes at or above Z are zero. The last information column of a job is
accepted only while the parity set is free, so one job's parity is worked out
while the next job's information columns are summed.

The core sends only columns that keep at least one lane. It tracks the codeword
position of each column and keeps the first min(K - S, N - P) positions of the
information part and the first N - P positions of the whole codeword, as a kept
prefix of each column, so shortened and punctured columns cost no output cycle.
Punctured parity rows are still walked, one per cycle, so that the last row is
checked. The last sent column carries ``core_out_last``.

Sent information columns wait in a queue of eight in front of a two-column
output queue. The parity of a job follows its own information columns and
precedes those of the next job, which is decided by a job bit that alternates
between jobs and is stored with each queued column. The first parity column
is ready seven cycles after the last information column is accepted. At
Z = 64 a column is one egress beat, so a job leaves without a gap when the
queue holds at least seven of its columns at that point, as it does behind a
longer frame. A job that starts on an empty pipeline, such as the first one
after the egress has run dry, has a gap of a few cycles before its parity.

Jobs flow through the encoder in the order they were taken, and each unit
starts its part of the next job as soon as it has finished its part of the
current one. The intake takes a job in about eight cycles when its table is
ready, so while the egress sends frame n, job n + 1 can be in the core, job
n + 2 in its payload read and job n + 3 in the intake. The egress queue of
four jobs and the packer's queue of four bound how far the intake runs ahead.

The table keeps four banks, each tagged by the intake with a code id and
generation, and each with a count of the jobs that use it. A job holds its
bank from the lookup until its last information column has been read by the
core. When no tag matches, the intake waits for a bank with no user, takes the
one used least recently, clears its tag and starts the build. A commit or
invalidate pulse for a code id clears the tag of every bank that holds that
id, because the 8-bit generation wraps and a table kept across 255 commits
would otherwise match the new code. A build that sees such a pulse between its
lookup and its end serves its own job but leaves its bank untagged.

Four banks keep the tables of up to four codes in use, so codes that
alternate or rotate find their tables built after their first job. The build
places several entries per cycle, so that the first jobs of a rotation, which
all build, have their tables while the first frame is sent. Keeping a table
for each of the 16 resident codes, built at commit, would also remove the
builds, but it needs four times this storage and a second build path beside
the code table's validator.

A build requests the code's pool words through the encoder port of the code
store, keeping at most four words requested or queued, and places all the
entries of one word per cycle where it can. The entry of layer l in column
j below k_b goes into slot f of that column, where f counts the column's
entries before it, and slot f of column j is the bank's field of word j in
slot RAM (f + j) mod 8. This turn spreads the first circulants of neighbouring
columns over different RAMs. The build has two stages. The first works out
the layer, slot and RAM of every entry of the head word and moves the fill
counts on as the word leaves it. The head word is held in a register, which
is zero while the response queue is empty, and each column adds the number of
the word's entries that fall in it, so no count waits on another entry's
lookup. The second holds the resolved word and
writes its entries, and an entry waits for the next cycle only when an
earlier entry of the same word claims its RAM. The first stage resolves the
next word while the second places the current one, so the fill count lookup
and the RAM choice of one word are not in the same cycle as the write of
another: as one path they took 29 logic levels. A build writes only its
bank's field, through the write mask of ``crn_ram_1r1w``, so each slot RAM is
one 128 x 64 register file macro. The build holds its bank one-hot, and a
RAM's mask selects the bank's field only while that RAM is written. The fill
counts are final once the last word leaves the first stage, and they are
copied into the bank in the next cycle from a registered enable per bank.
The last word spends at least that cycle in the second stage, so the copy
is done when the build reports its end. The core's read picks the bank's field and turns the
eight RAM outputs back into slot order. In the transmit path testbench, with
a pool latency of two cycles, a code of 640 circulants (``mb32_e640``) builds
in 194 cycles. An uncorrectable entry completes the job CODE_ECC_ERROR and
leaves the bank untagged. The packer sends the bank of the job whose columns it cuts
beside each column, and the core's table read uses it.

The intake reads the whole payload with one ``RD_PAYLOAD`` request, and the
DMA engine keeps bursts in flight as far as the client's 64-beat return
buffer allows. The next job's request is made as soon as the engine takes it,
so its beats queue behind the current job's. The packer's beat former works
through the jobs of its queue one after the other. Payload beats are masked
past the payload length, fed to ``crn_crc32`` with their byte counts, and
queued as 256-bit information beats. The beat that holds the CRC position
waits for the CRC result, about ten cycles after the last payload beat, and
the shortened zeros follow. Columns are cut from a window of two queued beats
with a bit offset that advances by Z per column. The last column of a job
takes every beat of the job, so the next job starts at offset 0.

The cutter holds its job's geometry, bank, last column index and lane mask in
registers, which feed the core directly. They are loaded in the cycle the last
column is taken, from the next queued job or from the job entering the queue
in that cycle, and from the entering job while the queue is empty. The next
job's first column can therefore be cut in the following cycle, as before.

The egress stage packs the kept lanes of each column into a buffer behind the
bits it holds and sends a 64-bit beat whenever 64 bits are ready or the job's
last bits are in. A column is taken only while fewer than 64 bits are held, and
two beats can be queued in one cycle, so the buffer is the larger of ``LANES``
and 64 bits, plus 64 (320 bits at 256 lanes, 128 bits at 32 and 64 lanes), with
a fill count that reaches the full width. TLAST goes on beat ceil(E/64) - 1,
counted from 0, and bits past E are zero because the buffer is zero past its
fill. The last beat empties the buffer, and in the same cycle the next job's
first column is taken from a staging register, so the next frame's first beat
follows at once. Beats are queued in front of the port, each with its TDEST, so
``tx_tready`` reaches only the queue. The queue entries have no reset, so the
port fields are gated with ``tx_tvalid`` and read zero while no beat is
offered, which keeps them known from reset at the cost of one gate. The queue
holds eight beats but takes one only while it holds fewer than two plus a lead.
When the gearbox holds two beats or more of a frame it queues two in one cycle,
which happens only with columns wider than a beat, and each such cycle adds one
to the lead, up to six. A beat held waiting by the port drops the lead to 0. So
while the port takes every beat, a frame of Z above 64 runs up to seven beats
ahead of it, and a frame of Z = 64 keeps that lead, one column a cycle against
one beat a cycle. The lead covers the start of a frame of narrow columns: the
core sends one column a cycle, so a frame of Z = 16 needs four cycles for its
first beat, and with a queue of two beats the egress idled three cycles before
each such frame in the rotation of the use case 1 code, a code of Z = 64 and
one of Z = 16 (``tx_b2b_rotate``). The table builds were no longer the cause
there, because with four banks only the first job of each code builds, behind
the first frame. Once the port holds a beat waiting, the queue takes a beat
only while it holds fewer than two, as before, so under back pressure an abort
cuts a frame as early as before. Sending narrow columns several at a time from
the core would also close the gap, without the lead, but it needs a multi-entry
read and shifters on the core's information queue.

An abort of the job's ring, or a column flagged with a read error, cuts the
frame: held bits are dropped and the job's remaining columns are drained from
the core. The egress stage counts the beats of earlier frames that are still
queued ahead of the frame it fills. While that count is not zero, none of the
frame's beats has been offered on the port, so the cut moves the queue's write
pointer back to the frame's first slot and the frame sends nothing. Its beats
were queued early only to keep the port busy between frames. Once the count is
zero, an abort keeps only the head beat when it is offered and not taken in
the cut cycle, and moves the write pointer to the slot behind it, so the
discard beat is queued next. ``ring_aborting`` is high in the cycle in which
the abort write completes, so from that cycle on at most one data beat of the
cut frame leaves, either taken in that cycle or held by ``tx_tready`` until it
is taken. A read error keeps the beats already queued, and the discard beat
follows them. A job whose ring is aborted when the egress comes to it is cut
before its first beat in the same way. Records go into the completion queue
when a frame ends, and a record whose job sent beats leaves for the reorder
buffer only after its frame's last beat has left the port, counted by the
beats with TLAST that have left. Records of jobs that were not encoded go
through the same queue in job order.

At Z = 256 a column is 256 bits, four egress beats, so the egress port and
not the core sets the rate of a frame. Below Z = 64 a column is less than a
beat and the egress can idle inside a frame. It can also idle inside a frame
that starts while its payload is still being read, such as the first frame
after the encoder was idle.
