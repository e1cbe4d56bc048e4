Caroni-LDPC interface specification
===================================

Caroni-LDPC decodes hard-input quasi-cyclic LDPC frames and encodes
information for transmission. Frames arrive on a 64-bit line stream or from
memory, are decoded by one of up to four layered Gallager-E decoder cores, and
leave as decoded information in memory with one completion entry per job.
Encode jobs read information from memory and leave on a 64-bit stream to the
transmit framer. Software drives the block through eight descriptor rings and
an APB4 register block. This document specifies everything that is seen at the
ports and in the registers, and it is the reference for verification.

Ports
-----

The subsystem has one clock and one reset. Every port is synchronous to
``clk``.

.. list-table:: Clock, reset and interrupt
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - the subsystem clock, 600 MHz
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``irq``
     - out
     - 1
     - interrupt, level, active high

.. list-table:: APB4 subordinate
   :header-rows: 1

   * - port
     - dir
     - width
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1
   * - ``apb_paddr``
     - in
     - 16
   * - ``apb_pprot``
     - in
     - 3
   * - ``apb_pwdata``
     - in
     - 32
   * - ``apb_pstrb``
     - in
     - 4
   * - ``apb_pready``, ``apb_pslverr``
     - out
     - 1
   * - ``apb_prdata``
     - out
     - 32

.. list-table:: AXI4 manager
   :header-rows: 1

   * - port
     - dir
     - width
   * - ``axi_awid``, ``axi_arid``
     - out
     - 4
   * - ``axi_awaddr``, ``axi_araddr``
     - out
     - 48
   * - ``axi_awlen``, ``axi_arlen``
     - out
     - 8
   * - ``axi_awsize``, ``axi_arsize``
     - out
     - 3 (always 5, 32 bytes)
   * - ``axi_awburst``, ``axi_arburst``
     - out
     - 2 (always INCR)
   * - ``axi_awcache``, ``axi_arcache``
     - out
     - 4 (always 0011)
   * - ``axi_awprot``, ``axi_arprot``
     - out
     - 3 (always 000)
   * - ``axi_awvalid``, ``axi_arvalid``, ``axi_wvalid``, ``axi_wlast``,
       ``axi_bready``, ``axi_rready``
     - out
     - 1
   * - ``axi_awready``, ``axi_arready``, ``axi_wready``, ``axi_bvalid``,
       ``axi_rvalid``, ``axi_rlast``
     - in
     - 1
   * - ``axi_wdata``
     - out
     - 256
   * - ``axi_wstrb``
     - out
     - 32 (always all ones)
   * - ``axi_bid``, ``axi_rid``
     - in
     - 4
   * - ``axi_bresp``, ``axi_rresp``
     - in
     - 2
   * - ``axi_rdata``
     - in
     - 256

.. list-table:: Line ingress, AXI4-Stream subordinate
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``rx_tvalid``, ``rx_tlast``
     - in
     - 1
     - TLAST on the last beat of a codeword
   * - ``rx_tready``
     - out
     - 1
     -
   * - ``rx_tdata``
     - in
     - 64
     - hard bits, bit 0 first in time
   * - ``rx_tuser``
     - in
     - 64
     - erasure flag of the bit at the same position
   * - ``rx_tdest``
     - in
     - 3
     - ring number, sampled on the first beat of a frame

.. list-table:: Transmit egress, AXI4-Stream manager
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``tx_tvalid``, ``tx_tlast``
     - out
     - 1
     - TLAST on the last beat of a codeword
   * - ``tx_tready``
     - in
     - 1
     -
   * - ``tx_tdata``
     - out
     - 64
     - codeword bits, bit 0 first, bits past the end zero
   * - ``tx_tuser``
     - out
     - 1
     - set with TLAST when the frame was cut short and must be discarded
   * - ``tx_tdest``
     - out
     - 3
     - from the descriptor

Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``NUM_CORES``
     - 4
     - decoder cores, 1 to 4
   * - ``LANES``
     - 256
     - lanes per core, the largest Z
   * - ``ENABLE_ENCODER``
     - 1
     - encoder, rate matcher and egress. When 0 the egress is idle and TX jobs
       complete with UNSUPPORTED.
   * - ``ENABLE_ARQ``
     - 1
     - ARQ combiner. When 0 a job with ``combine`` set completes with
       UNSUPPORTED.
   * - ``ENABLE_STATS``
     - 1
     - statistics counters and the corrected-bit count. When 0 they read zero.

The CAPABILITY register reports the build.

Reset
-----

``rst_n`` is asynchronous and active low. Its deassertion is synchronized
inside the block, and the block leaves reset two rising edges of ``clk`` after
``rst_n`` rises. While ``rst_n`` is low and until the block leaves reset,
``apb_pready``, ``rx_tready``, ``axi_awvalid``, ``axi_arvalid``,
``axi_wvalid``, ``tx_tvalid`` and ``irq`` are low, and no port accepts a
transfer. The AXI4 ``axi_bready`` and ``axi_rready`` are also low. An APB
access that starts in the first cycle after the block leaves reset completes
normally.

Reset returns every register to its reset value, every ring to DISABLED with
zero indices, empties every queue, the fault log and the reorder buffer, and
invalidates every code. RAM contents (code pool, core memories) are not
cleared and are never relied on. There is only one clock domain, so the whole
block is reset together, and there is no soft reset. The AXI4 memory system,
the line source and the transmit framer must be reset together with the block,
because a transfer that was under way at reset is abandoned. Software recovers
a ring without reset by aborting it.

Data formats
------------

A channel position holds a hard bit and an erasure flag. Hard bit 0 stands for
+1 and hard bit 1 for -1. The channel value Y is 0 when the erasure flag is
set, and the hard bit is kept.

Codeword position b is lane b mod Z of block column b div Z. In memory,
position b is bit b mod 8 of byte b div 8 of the buffer. On the streams,
position order is time order and ``TDATA`` bit 0 comes first.

A column word is 64 bytes, two 32-byte beats: the hard bits of lanes 0 to 255,
then their erasure flags, with lanes at or above Z zero. Memory frames, ARQ
first copies and saved copies use this format, n_b column words in column
order, so a frame occupies n_b x 64 bytes.

Output buffers hold decoded bits in memory order starting at bit 0 of byte 0,
padded with zero bits to a whole number of 32-byte beats.

Codes
-----

A code has these parameters:

.. list-table::
   :header-rows: 1

   * - parameter
     - range
   * - Z, the circulant size
     - a multiple of 4 from 16 to ``LANES``
   * - m_b, block rows (layers)
     - 3 to 32
   * - n_b, block columns
     - m_b + 1 to 128, with N = n_b x Z at most 32,768
   * - entries (circulants)
     - 1 to 640
   * - S, shortened positions
     - see rule 9
   * - P, punctured positions
     - see rule 9
   * - CRC
     - on or off
   * - weight table
     - 16 weights of 2 bits (0 to 3)

K = (n_b - m_b) x Z is the information length, k_b = n_b - m_b, and
E = N - S - P is the transmitted length. Shortening removes the last S
information positions (K - S to K - 1), which are zero and not transmitted.
Puncturing removes the last P positions of the codeword. With CRC, positions
K - S - 32 to K - S - 1 carry the zlib CRC-32 of positions 0 to K - S - 33,
written as four bytes with the least significant byte first, in memory bit
order.

A code is stored in the code pool as a list of 26-bit entries, layer by layer
from layer 0. Inside a layer the order is the column order chosen by software,
and the decoder processes the entries in exactly that order. The order inside
a layer sets the decode time but not its result. A column at place a of
layer l and at place b of layer l + k, the next layer that holds it (counted
on into the next iteration), costs no stall when b >= a + 10 - D, where D is
the number of entries of the layers between the two. An order in which every
column meets this rule decodes without column stalls.

.. list-table:: Code entry
   :header-rows: 1

   * - bits
     - field
   * - 6:0
     - block column
   * - 14:7
     - shift s, below Z
   * - 15
     - end of layer, set on the last entry of each layer
   * - 25:16
     - reserved, zero

An entry (column j, shift s) in layer l connects check lane i of layer l to
position lane (i + s) mod Z of column j.

The validator checks these rules in order on commit and reports the first rule
that is broken (CODE_STATUS result):

#. Z is a multiple of 4 from 16 to ``LANES``.
#. m_b is 3 to 32, n_b is m_b + 1 to 128, and n_b x Z is at most 32,768.
#. The entry count is 1 to 640, exactly m_b entries have end of layer, and the
   last entry has it.
#. Every entry has a column below n_b, a shift below Z and zero reserved bits.
#. No (layer, column) pair appears twice.
#. Every layer has 7 to 20 entries.
#. Every column has 1 to 8 entries.
#. The parity part is dual-diagonal. Column k_b has entries in exactly layers
   0, r and m_b - 1, with 0 < r < m_b - 1, shifts x, 0 and x. Column k_b + i
   for i from 1 to m_b - 1 has entries in exactly layers i - 1 and i, both
   with shift 0.
#. S + P is below N, S is at most K and P is at most N - K. Puncturing
   therefore never reaches into the information part, with or without
   shortening, which the line ingress relies on when it places a frame. With
   CRC, K - S - 32 is at least 8 and a multiple of 8.
#. The region base is a multiple of 8 and base plus count is at most 12,288.

The validator streams the entries once. After rules 1, 2 and the entry count
of rule 3 it stops at the first uncorrectable entry with result 12 (ECC).
Entries past the pool end read as zero, so a region that runs past it breaks
rule 3 with its last entry and is refused. A rule broken by one entry reports
that entry as the entry index, such as the (m_b + 1)-th end of layer, the
ninth entry of a column, or a parity entry in a wrong layer or with a wrong
shift. Rules judged on the whole list (a missing end of layer, an empty
column, a missing parity entry) report the last entry, and rule 6 reports the
last entry of the layer. A commit that fails validation, or is refused as
busy, leaves the code, its validity and its generation as they were.
CODE_COMMIT[1] invalidates the code, so its current generation drains like a
previous one. It is refused with result 11 (busy) while the previous
generation still has jobs in flight, and reports result 0 otherwise. If both
bits are written at once, the commit is taken.

A job is dispatched when it takes the current generation of its code and
starts to count as a job in flight of that generation. It counts until it
completes, also while it waits for a decoder buffer, and it decodes and
reports with that generation. RX_MEM and TX jobs are dispatched two cycles
after their descriptor is consumed. An RX_LINE job is dispatched three cycles
after its descriptor is consumed, or later while the dispatcher is still busy
with the receive job before it. A job that ends before it takes a
generation, such as one with a bad descriptor or an invalid code, is never
dispatched.

A commit that passes validation takes effect at most 16 cycles after its
validation ends, whatever jobs of the code are dispatched or complete in those
cycles, and CODE_STATUS[0] stays set until it has. A commit of a code under
saturating traffic of that code therefore completes at most 16 cycles later
than the same commit on an idle block, plus the granularity of the APB polls
that observe CODE_STATUS. The commit is refused with result 11 when the
validation ends if a job of the previous generation has been dispatched in
the meantime. A job dispatched before the commit takes effect reports the old
generation, and a job dispatched after it reports the new one.

The code pool is not cleared by reset. The first window write to a pool word
after reset sets the other seven entries of that word to zero, so that random
power-up contents never raise an error. Errors in words not written since
reset are neither corrected nor logged, and the scrubber visits only written
words.

Decoding rule
-------------

Every code has a weight table. Iteration t, counted from 0, uses weight
w = table[min(t, 15)]. Messages are ternary (-1, 0, +1), where 0 means doubt.
Each column keeps a running sum V of its check messages, in [-8, 8]. Each edge
keeps its last check-to-variable message c2v.

At frame start V = 0, every c2v = 0, and every stored decision bit equals the
channel hard bit.

Layers are processed in order, and inside a layer the entries in their stored
order. For each entry of a layer, with the values of V as they were before the
layer:

#. E = V - c2v_old, in [-7, 7].
#. v2c = sgn(w x Y + E), with sgn(0) = 0.
#. The decision read for the row is the column's current ternary decision.

Over the layer, each check lane keeps the number of zero v2c (0, 1 or 2 and
more) and the product of the signs of its nonzero v2c. Then for each entry:

#. c2v_new is 0 when the lane's zero count, less the entry's own zero, is
   above 0. Otherwise it is the sign product times the entry's own v2c, or the
   sign product when the entry's own v2c is 0.
#. V_new = E + c2v_new.
#. The ternary decision is sgn(w x Y + V_new), or Y when that is 0. It is
   undecided (0) exactly when the position is erased and V_new is 0.
#. The stored decision bit is the sign of the decision when decided, and the
   channel hard bit otherwise.

A check (a lane of a layer) is satisfied as processed when none of the
decisions read for its row is undecided and the XOR of their stored bits is
0. A decision has changed when the new ternary decision differs from the one
read for the entry. The unsatisfied count of an iteration is the number of
unsatisfied checks over all layers and the Z lanes below Z.

After iteration t the decode stops, if early termination is enabled, when
iteration t had no unsatisfied check and no changed decision. Otherwise it
stops after the descriptor's maximum iteration count. A frame is converged when
its last executed iteration met that condition. It is good when it is
converged and, if the code has a CRC, the CRC matches. An all-erasure frame
never converges.

The reported unsatisfied count is that of the last executed iteration. The
corrected-bit count is the number of transmitted positions, information and
parity, that are not erased after combining and whose stored decision bit
differs from their hard bit after combining, whatever the output form.

Registers
---------

Registers are 32 bits wide at 32-bit aligned addresses. Reads of reserved bits
return 0 and writes to them are ignored. ``PSTRB`` must be all ones for a
write, otherwise the write is ignored and ``PSLVERR`` is set. An access to an
address with no register returns 0 with ``PSLVERR`` set. The access types are
RO (read only, writes ignored without error), RW, W1C (write 1 to clear) and
WO (reads return 0).

.. list-table:: Global registers
   :header-rows: 1

   * - offset
     - name
     - type
     - reset
     - fields
   * - 0x0000
     - ID
     - RO
     - 0x43524E4C
     - block identifier
   * - 0x0004
     - VERSION
     - RO
     - 0x00010000
     - version
   * - 0x0008
     - CAPABILITY
     - RO
     - build
     - [2:0] cores, [12:4] lanes, [16] encoder present, [17] ARQ combiner
       present, [18] statistics (``ENABLE_STATS``)
   * - 0x0010
     - IRQ_STATUS
     - W1C
     - 0
     - [7:0] ring completion, [15:8] ring error, set when the ring goes to
       ERROR, [16] fault logged, [17] line frame dropped, [18] core left
       service, [19] code commit done, set whenever CODE_STATUS takes the
       result of a commit or an invalidation, whatever the result
   * - 0x0014
     - IRQ_ENABLE
     - RW
     - 0
     - same bits as IRQ_STATUS
   * - 0x0020
     - CORE_STATUS
     - RO
     - all in service
     - [3:0] in service, [11:8] busy
   * - 0x0024
     - CORE_CMD
     - WO
     -
     - [3:0] return core to service, [11:8] take core out of service
   * - 0x0028
     - FAULT_LIMIT
     - RW
     - 4
     - [7:0] faults after which a core leaves service, 0 for never
   * - 0x002C
     - WATCHDOG
     - RW
     - 0x40000
     - [23:0] cycle limit of one decode, 0 for none
   * - 0x0030
     - CORE_FAULTS
     - RO
     - 0
     - fault count of core c in bits [8c+7:8c], saturating at 255
   * - 0x0040
     - LOG_STATUS
     - RO
     - 0
     - [4:0] records held, [8] overflow, [31:16] events lost, saturating
   * - 0x0044
     - LOG_DATA0
     - RO
     - 0
     - cycle stamp [31:0] of the oldest record
   * - 0x0048
     - LOG_DATA1
     - RO
     - 0
     - [3:0] kind, [6:4] memory or source (both under Faults and
       recovery), [9:8] core, [14:12] ring, [31:16] descriptor index
   * - 0x004C
     - LOG_DATA2
     - RO
     - 0
     - [15:0] address, [31:16] cycle stamp [47:32]
   * - 0x0050
     - LOG_DATA3
     - RO
     - 0
     - [0] the fault hit a re-decode (repeat fault)
   * - 0x0054
     - LOG_POP
     - WO
     -
     - [0] remove the oldest record, [1] clear overflow and events lost
   * - 0x0060
     - STATS_SNAP
     - WO
     -
     - [0] copy every counter into the snapshot
   * - 0x0064
     - STATS_SEL
     - RW
     - 0
     - [3:0] counter, [7:4] unit (rings 0 to 7, cores 8 to 11)
   * - 0x0068
     - STATS_LO
     - RO
     - 0
     - snapshot of the selected counter, bits [31:0]
   * - 0x006C
     - STATS_HI
     - RO
     - 0
     - snapshot of the selected counter, bits [47:32]
   * - 0x0080
     - CODE_SEL
     - RW
     - 0
     - [3:0] code for staging, commit and CODE_INFO
   * - 0x0084
     - CODE_GEOM
     - RW
     - 0
     - [8:0] Z, [23:16] n_b, [29:24] m_b
   * - 0x0088
     - CODE_REGION
     - RW
     - 0
     - [13:0] first pool entry, [25:16] entry count
   * - 0x008C
     - CODE_SHORTEN
     - RW
     - 0
     - [15:0] S
   * - 0x0090
     - CODE_PUNCTURE
     - RW
     - 0
     - [15:0] P
   * - 0x0094
     - CODE_FLAGS
     - RW
     - 0
     - [0] CRC
   * - 0x0098
     - CODE_WEIGHTS
     - RW
     - 0
     - weight of table entry t in bits [2t+1:2t]
   * - 0x009C
     - CODE_COMMIT
     - WO
     -
     - [0] validate the staging registers and commit them as code CODE_SEL,
       [1] invalidate code CODE_SEL
   * - 0x00A0
     - CODE_STATUS
     - RO
     - 0
     - [0] validation running, [7:4] result of the last commit,
       [25:16] entry index where the rule broke
   * - 0x00A4
     - CODE_VALID
     - RO
     - 0
     - [15:0] one bit per valid code
   * - 0x00A8
     - CODE_INFO
     - RO
     - 0
     - for code CODE_SEL: [7:0] current generation, [15:8] jobs in flight of
       the current generation, [23:16] jobs in flight of the previous
       generation. The generation is 1 after the code's first commit since
       reset and steps by one with each later commit that takes effect, going
       from 255 back to 1. An invalidation leaves it as it was
   * - 0x00C0
     - POOL_ADDR
     - RW
     - 0
     - [13:0] pool entry, [31] increment after each POOL_DATA access, also a
       refused one (a write with partial ``PSTRB`` makes no access and does
       not increment)
   * - 0x00C4
     - POOL_DATA
     - RW
     - 0
     - [25:0] entry data of pool entry POOL_ADDR. An access to an entry from
       12,288 on is refused with ``PSLVERR``, the pool is unchanged and a
       read returns 0
   * - 0x00C8
     - POOL_STATUS
     - RO
     - 0
     - [15:0] corrected entries, saturating, [16] last read was corrected,
       [17] last read was uncorrectable

Each ring r has a block of registers at 0x1000 + 0x40 x r.

.. list-table:: Ring registers (offset within the ring block)
   :header-rows: 1

   * - offset
     - name
     - type
     - reset
     - fields
   * - 0x00
     - DESC_BASE_LO
     - RW
     - 0
     - descriptor ring base [31:5], bits [4:0] read 0
   * - 0x04
     - DESC_BASE_HI
     - RW
     - 0
     - [15:0] base [47:32]
   * - 0x08
     - CONFIG
     - RW
     - 0
     - [1:0] type (0 RX_LINE, 1 RX_MEM, 2 TX), [11:8] log2 of ring entries
       (1 to 12), [19:16] log2 of completion queue entries (1 to 12)
   * - 0x0C
     - CONTROL
     - RW
     - 0
     - [0] enable, [1] abort (write 1, reads 0)
   * - 0x10
     - PRODUCER
     - RW
     - 0
     - [15:0] producer index, written by software
   * - 0x14
     - CONSUMER
     - RW
     - 0
     - [15:0] consumer index, kept by hardware
   * - 0x18
     - CQ_BASE_LO
     - RW
     - 0
     - completion queue base [31:5], bits [4:0] read 0
   * - 0x1C
     - CQ_BASE_HI
     - RW
     - 0
     - [15:0] base [47:32]
   * - 0x20
     - CQ_HEAD
     - RW
     - 0
     - [15:0] completion head, written by software
   * - 0x24
     - CQ_TAIL
     - RW
     - 0
     - [15:0] completion tail, kept by hardware
   * - 0x28
     - STATUS
     - RO
     - 0
     - [2:0] state (0 DISABLED, 1 RUNNING, 2 STOPPING, 3 STOPPED, 4 ERROR),
       [4] DMA error on a descriptor fetch or completion write (errors on job
       data do not set it), [13:8] jobs in flight
   * - 0x2C
     - COALESCE
     - RW
     - 0
     - [7:0] completions per interrupt (0 and 1 both mean every completion),
       [31:8] timer in cycles, 0 for none
   * - 0x30
     - DROPS
     - RO
     - 0
     - line frames dropped, saturating

Descriptor rings
----------------

A ring is an array of 2^n descriptors of 32 bytes at a 32-byte aligned base.
Ring indices are free-running 16-bit counters, and index i names slot
i mod 2^n. Software writes descriptors and then the producer index. The ring
holds PRODUCER - CONSUMER (mod 2^16) posted descriptors. A PRODUCER write that
would make this exceed the ring size is refused with ``PSLVERR``. You must not
write a PRODUCER value that makes PRODUCER - CONSUMER smaller. The block does
not refuse such a write, and its outcome is not specified.

Each ring has a completion queue of 2^m entries of 32 bytes with a hardware
tail and a software head, both free-running. Hardware begins to write the
entry at index i only while i - HEAD is below 2^m, so it never overwrites an
entry that HEAD has not passed. The entry at index i carries phase bit
1 - ((i >> m) & 1), so the first pass through the queue writes phase 1, the
second phase 0, and so on. Software zeroes the queue before it enables the
ring.

Ring states follow software commands:

.. list-table::
   :header-rows: 1

   * - state
     - meaning
   * - DISABLED
     - after reset. Configuration and indices can be written.
   * - RUNNING
     - set by writing CONTROL.enable = 1 in DISABLED or STOPPED. Descriptors
       are fetched and jobs run.
   * - STOPPING
     - after CONTROL.abort, or CONTROL.enable = 0 while RUNNING. No descriptor
       is consumed. After an abort, jobs in flight stop at their next safe
       point with ABORTED. After a plain disable, jobs in flight complete
       normally.
   * - STOPPED
     - every job of the ring has finished, and its completion entry is
       written or, after a completion write error, waits for the next enable.
       Configuration and indices can be written and the ring can be enabled
       again.
   * - ERROR
     - a descriptor fetch or completion write got SLVERR or DECERR, or a
       descriptor word was uncorrectable in the read engine's return buffer.
       The ring consumes no more descriptors, and the descriptor whose fetch
       failed is not consumed. Every job already consumed runs to its end.
       Their entries are written as usual, except after a completion write
       error, when the failed entry and every later one wait. When no job is
       running and no entry write is outstanding, the ring goes to STOPPED
       with STATUS[4] set.

CONFIG, DESC_BASE, CQ_BASE, CONSUMER and CQ_TAIL can be written only in
DISABLED and STOPPED. A write in another state is refused with ``PSLVERR``
and changes nothing.

Setting CONTROL.enable in DISABLED or STOPPED is refused with ``PSLVERR``, and
changes nothing, when CONFIG holds type 3 or a ring or queue size outside 1 to
12. CONTROL.enable reads the value last written. An abort in DISABLED, STOPPED
or ERROR is ignored, and an abort written before the error still applies to
the jobs in flight. An error on a descriptor fetch moves a RUNNING ring to
ERROR, and an error on a completion write moves a RUNNING or STOPPING ring to
ERROR. STATUS[4] is set by such an error and cleared when the ring is next
enabled.

After a completion write error, CQ_TAIL stays at the failed entry, and the
entries of the ring wait from there on. Writes of later entries that were
already issued when the error response arrived can still reach memory with
their phase bit, but CQ_TAIL does not cover them. When you enable the ring
again, the waiting entries are written first, in descriptor order and from
the index in CQ_TAIL on, and then the ring goes on with its later jobs. An
entry that reached memory beyond CQ_TAIL is therefore written again, with the
same content if CQ_TAIL, CQ_BASE and the queue size were not changed. In
STOPPED you can write CQ_BASE, CONFIG, CQ_HEAD and CQ_TAIL as usual, and the
waiting entries are written to the queue as it is configured at the enable.
Their fields other than the phase bit do not change. While they wait they
count as jobs in flight in STATUS[13:8].

A job exists from the moment its descriptor is consumed, and every consumed
descriptor produces exactly one completion entry, in descriptor order within
its ring, whatever the outcome. An RX_LINE descriptor is consumed by the first
beat of an accepted line frame. RX_MEM and TX descriptors are consumed only
when a core buffer or the encoder can take the job.

CONSUMER moves only when a descriptor is consumed, never when it is fetched.
When a ring reaches STOPPED with STATUS[4] set, CONSUMER therefore holds the
index of the ring's oldest descriptor that was not consumed. That is the
descriptor whose fetch failed, or an earlier one that was fetched but not yet
consumed. When you enable the ring again without writing CONSUMER, the block
fetches that descriptor again, and its job and the later ones complete
normally if memory now answers OKAY.

The reorder buffer holds 32 entries per ring. A job takes its ring's next entry
when it is created, and the completion entry of the oldest job of each ring is
written once its record is complete and the completion queue has room. The
job keeps its entry until its completion entry has an OKAY B response. A ring
with no free entry creates no job. A completion entry is written only after
every data write of its job has its B response, and CQ_TAIL and the interrupt
move only after the entry's own B response.

.. list-table:: Descriptor (32 bytes)
   :header-rows: 1

   * - bytes
     - bits
     - field
     - used by
   * - 0 to 3
     - [3:0]
     - code id
     - all
   * -
     - [11:4]
     - maximum iterations, 1 to 255
     - RX
   * -
     - [12]
     - early termination
     - RX
   * -
     - [13]
     - whole codeword output instead of information
     - RX
   * -
     - [14]
     - save the channel copy when the frame is not good
     - RX
   * -
     - [15]
     - combine with the first copy at ``addr_in`` (ARQ)
     - RX_LINE
   * -
     - [18:16]
     - egress TDEST
     - TX
   * -
     - [31:19]
     - reserved, zero
     -
   * - 4 to 7
     - [31:0]
     - tag, copied to the completion entry
     - all
   * - 8 to 15
     - [47:0]
     - ``addr_out``, output buffer
     - RX
   * - 16 to 23
     - [47:0]
     - ``addr_in``, memory frame (RX_MEM), first copy (RX_LINE with combine),
       payload (TX)
     - all
   * - 24 to 31
     - [47:0]
     - ``addr_save``, saved copy
     - RX with save

A descriptor completes with BAD_DESCRIPTOR when a reserved bit is set, an
address that the job uses has bits [4:0] or [63:48] set, the maximum iteration
count of an RX job is 0, or combine is set on an RX_MEM ring. An RX_LINE
descriptor that completes with BAD_DESCRIPTOR, CODE_INVALID or UNSUPPORTED
still takes its line frame, which is drained to TLAST.

Completion entries
------------------

.. list-table:: Completion entry (32 bytes)
   :header-rows: 1

   * - bytes
     - bits
     - field
   * - 0 to 3
     - [7:0]
     - status
   * -
     - [15:8]
     - iterations executed (0 when not decoded)
   * -
     - [19:16]
     - code id
   * -
     - [27:20]
     - code generation used, as CODE_INFO gives it (0 when no code was used)
   * -
     - [28]
     - converged
   * -
     - [29]
     - the code has a CRC and the frame was decoded
   * -
     - [30]
     - the CRC matched
   * -
     - [31]
     - phase
   * - 4 to 7
     - [31:0]
     - tag from the descriptor
   * - 8 to 11
     - [15:0]
     - descriptor index (the consumer index that consumed it)
   * -
     - [18:16]
     - ring
   * -
     - [20:19]
     - core that produced the output
   * -
     - [21]
     - the job was re-decoded after a fault
   * - 12 to 15
     - [15:0]
     - unsatisfied checks in the last iteration
   * - 16 to 19
     - [31:0]
     - corrected bits (0 when statistics are left out)
   * - 20 to 23
     - [31:0]
     - erased transmitted positions received
   * - 24 to 27
     - [31:0]
     - bytes written to ``addr_out``, the padded output length that the job
       issued
   * - 28 to 31
     -
     - reserved, zero

Bits that the table does not list are 0.

A receive job that is not decoded (every status from 3 to 14 except
DMA_WRITE_ERROR and ECC_ERROR after a decode) reports 0 in iterations, generation, converged,
both CRC bits, core, retried, unsatisfied checks, corrected bits, erasures and
bytes written.

The bytes written of a decoded job count the output that the job issued to
``addr_out``, padded to whole 32-byte beats, whatever the write responses
were. A DMA_WRITE_ERROR completion therefore gives the same count as an OK
completion of the same frame, and the output of such a job must not be
trusted.

When a job's completion record cannot be read whole from the reorder buffer,
the entry has status ECC_ERROR, or the readable status when that ranks above
ECC_ERROR. It still carries its own ring and descriptor index, so every
descriptor of the ring has its own entry. Every other field that could not be
read, the tag among them, reads 0.

.. list-table:: Status codes
   :header-rows: 1

   * - code
     - name
     - given when
   * - 0
     - OK
     - the frame is good and its output is written, or a TX frame was sent
   * - 1
     - DECODE_FAIL
     - iterations exhausted without convergence, output written
   * - 2
     - CRC_ERROR
     - converged but the CRC does not match, output written
   * - 3
     - LENGTH_ERROR
     - a line frame whose TLAST did not arrive on beat ceil(E/64), not decoded
   * - 4
     - BAD_DESCRIPTOR
     - see Descriptor rings
   * - 5
     - CODE_INVALID
     - the code id names no valid code
   * - 6
     - CODE_ECC_ERROR
     - an uncorrectable code entry was read for the job
   * - 7
     - DMA_READ_ERROR
     - SLVERR or DECERR on a read of the job's data
   * - 8
     - DMA_WRITE_ERROR
     - SLVERR or DECERR on a write of the job's data
   * - 9
     - REPEAT_FAULT
     - the re-decode of a faulted job faulted again
   * - 10
     - NO_CORE
     - the job needed a core, a re-decode or a move while no other core was in
       service
   * - 11
     - ABORTED
     - the ring was aborted before the job finished
   * - 12
     - UNSUPPORTED
     - the job needs a unit that the build left out
   * - 13
     - CORE_FAULT
     - reserved, never given. Every core fault is re-decoded or ends in
       REPEAT_FAULT or NO_CORE (see Faults and recovery)
   * - 14
     - ECC_ERROR
     - an uncorrectable error in a shared RAM holding the job's record or data

When several apply, the first in this order is given: BAD_DESCRIPTOR,
UNSUPPORTED, CODE_INVALID, ABORTED, LENGTH_ERROR, DMA_READ_ERROR,
CODE_ECC_ERROR, REPEAT_FAULT, NO_CORE, DMA_WRITE_ERROR, ECC_ERROR, then the
decode outcome.

Receive jobs
------------

A line frame starts with its first beat. It is accepted when its ring (from
``rx_tdest``) is RX_LINE and RUNNING, has a posted descriptor and a free
reorder entry, and at least one core is in service. The ring has a posted
descriptor when PRODUCER differs from CONSUMER at the first beat, whether or
not the block has read that descriptor from memory yet. Otherwise every beat up
to TLAST is taken with ``rx_tready`` high and dropped, the ring's DROPS counter
increments, and IRQ_STATUS[17] is set. An accepted frame can wait with
``rx_tready`` low until a core buffer is free. When its descriptor has been
read and a core buffer is free, its first beat still waits for the frame's
setup and is taken at most 16 cycles after it is presented. TLAST must arrive
on beat ceil(E/64), and the bits past E in the last beat are ignored. A frame
whose TLAST comes early, or that has no TLAST on that beat, completes with
LENGTH_ERROR and is not decoded. Its remaining beats up to TLAST are taken and
dropped.

A frame whose descriptor is posted but still being read waits with
``rx_tready`` low. The conditions above are checked again when the descriptor
arrives, and the frame is then accepted or dropped. It takes the descriptor no
later than 2L + 80 cycles after its first beat is presented, where L is the
longest time in cycles from the address handshake of a read burst to its last
data beat. The bound assumes that ``axi_arready`` is high whenever
``axi_arvalid`` is, and grows by the cycles in which an address waits for it.
Each ring reads up to two descriptors ahead of its frames, so when software
posts descriptors ahead of the line, frames of at least L + 40 beats never wait
for their descriptor. If the ring leaves RUNNING while the frame waits, the
frame is dropped as above. This happens when the descriptor read ends with
SLVERR or DECERR (the ring goes to ERROR) and when the ring is aborted or
disabled.

The line bits fill transmitted positions in order. Shortened positions are
filled with hard bit 0, not erased, and punctured positions are erased, with
hard bit 0. An
RX_MEM job reads its frame from ``addr_in``, already in column word format
with shortened and punctured positions as the sender placed them. The erasure
count in the completion entry counts erased transmitted positions, after
combining when the frame is combined.

The decoded output is the information without shortened positions (K - S bits),
or the whole codeword (N bits) when the descriptor asks. It is written to
``addr_out`` for every decoded frame, whatever its status. The byte count in
the completion entry is the padded length of that output. When the output is
empty (S = K without CRC and information output), nothing is written and the
count is 0. When save is set and a decoded frame is not good, the channel copy,
after combining, is written to ``addr_save`` in column word format.

Combining with a first copy
~~~~~~~~~~~~~~~~~~~~~~~~~~~

When combine is set on an RX_LINE descriptor, the line frame is merged with a
first copy that you place at ``addr_in`` in column word format (n_b column
words, n_b x 64 bytes). The first copy is usually the saved copy of an
earlier reception of the same codeword. Every position of the line frame,
after shortened and punctured positions have been filled in, is merged with
the same position of the first copy:

.. list-table::
   :header-rows: 1

   * - line frame
     - first copy
     - result
   * - not erased
     - not erased, same hard bit
     - that hard bit, not erased
   * - not erased
     - not erased, other hard bit
     - the line hard bit, erased
   * - not erased
     - erased
     - the line hard bit, not erased
   * - erased
     - not erased
     - the first-copy hard bit, not erased
   * - erased
     - erased
     - the line hard bit, erased

A punctured position therefore takes the first copy's value when the first
copy has one. Lanes at or above Z of the first copy are ignored. A saved copy
of a combined frame holds the merged values, so it can be combined with a
later retransmission in turn.

The first copy is read as soon as the frame is accepted, ahead of the line
beats that need it. With Z = 256, combining holds ``rx_tready`` low for at
most L + 16 cycles in all beyond the same frame without combine, where L is
the latency of the first read burst of the first copy (from its AR handshake
to its first R beat). These cycles fall within the frame's first eight
columns. The frame's first two columns (eight beats) are taken with no more
hold than without combine, and the hold comes before its third column is
taken. When the first copy starts less than 16 beats below a 4 KB boundary,
its first burst ends at the boundary, and the cycles can come in two holds,
the second a few columns later. When L is at most 200 and the memory returns
the first copy's beats back to back from its first beat on, combining holds
``rx_tready`` low in no later column. Each column needs two memory beats, so
for Z of 128 or less a combined frame is taken at most at one column per two
cycles. The ``arq_rate`` test of ``dv/rx/run_arq.sh`` measures these figures
for a first copy that starts on a 4 KB boundary.

SLVERR or DECERR on any beat of the first copy completes the job with
DMA_READ_ERROR, and the frame is not decoded. Its beats up to TLAST are still
taken. An uncorrectable first-copy word in the read engine's return buffer
completes the job with ECC_ERROR in the same way.

An abort while a combined frame is in progress takes the frame to TLAST and
completes the job with ABORTED, also when first-copy reads are outstanding.
Those reads complete on the memory bus and their data is discarded. The next
combined frame waits for them, because the first copy of every frame is read
through the same read channel in order.

Transmit jobs
-------------

A TX job reads K - S bits of information from ``addr_in`` (K - S - 32 with
CRC), appends the CRC when the code has one, encodes, and sends the E
transmitted positions on the egress as ceil(E/64) beats with TLAST on the last
and zero bits past E. The completion entry is written after the last beat.
``tx_tdest`` carries the descriptor's egress TDEST. The egress can idle inside
a frame when Z is below 64, and inside a frame that starts while its payload
is still being read, such as the first frame after the encoder was idle.
While ``tx_tvalid`` is low, TDATA, TLAST, ``tx_tuser`` and ``tx_tdest`` are
zero, from the first cycle after reset.

The payload occupies ceil((K - S - 32c)/256) 32-byte beats at ``addr_in``,
where c is 1 with CRC and 0 without. Information bit b is bit b mod 8 of byte
b div 8, and the bits of the last beat past the payload are ignored. When the
payload is empty (S = K without CRC) nothing is read. Codeword positions go
out in position order, so TDATA bit i of beat j carries the (64j + i)-th
transmitted position.

Every TX ring shares one encoder, which takes jobs from the TX rings in
rotation and works on several of them at once. While the egress sends the
frame of one job, the jobs taken after it can have their descriptor consumed,
their code looked up, their code table built, their payload read and their
columns encoded. Jobs pass every step in the order they were taken, so jobs of
one ring are encoded and sent in descriptor order, and frames on the egress
never interleave. A TX descriptor is consumed when the encoder takes its job,
which can be long before the job's first beat is sent.

The encoder keeps the column-ordered tables of four codes, and a commit or
invalidation of a code drops every table of that code. A job whose code and
generation match none of them needs a table build, which runs while earlier
jobs are encoded and sent and replaces the least recently used table that no
job in progress reads. With ``tx_tready`` held high, the first beat of a
frame follows the last beat of the previous frame in the next cycle, as long as
the next job's payload has been read and its columns encoded in time.

A TX completion entry holds the fields below. Every other field is 0.

.. list-table:: TX completion fields
   :header-rows: 1

   * - field
     - value
   * - status
     - OK when the frame was sent whole, otherwise as listed below
   * - code id
     - from the descriptor
   * - generation
     - the generation of the code used, also for CODE_ECC_ERROR,
       DMA_READ_ERROR, ECC_ERROR and ABORTED. It is 0 for BAD_DESCRIPTOR and
       CODE_INVALID, because no code was taken
   * - tag, descriptor index, ring
     - as for every job

.. list-table:: TX status
   :header-rows: 1

   * - status
     - given when
     - egress
   * - BAD_DESCRIPTOR
     - a reserved bit is set, or ``addr_in`` has bits [4:0] or [63:48] set
     - nothing sent
   * - CODE_INVALID
     - the code id names no valid code
     - nothing sent
   * - CODE_ECC_ERROR
     - an uncorrectable code entry was read while the encoder copied the code
     - nothing sent
   * - DMA_READ_ERROR
     - a payload read returned SLVERR or DECERR
     - the frame is cut
   * - ECC_ERROR
     - a payload word was uncorrectable in the read engine's return buffer
     - the frame is cut
   * - ABORTED
     - the ring was aborted before the last beat was queued
     - the frame is cut

A cut frame that has sent at least one beat is ended with one more beat that
has TLAST and ``tx_tuser`` set and TDATA zero, before the completion is
written. This discard beat is the next beat on the egress after the last data
beat, and idle cycles can come between them. It is never a data beat, so a cut
frame has from 2 to ceil(E/64) beats. A frame cut before its first beat sends
nothing. A frame whose last beat has been offered on the egress (``tx_tvalid``
with TLAST and without ``tx_tuser``) completes OK even if its ring is aborted
before the record enters the reorder buffer. This is an exception to the abort
row of the table under Meeting requests.

An abort of a TX ring reaches the ring's jobs in the order they reach the
egress, and each of them is judged when the egress comes to it:

* a job whose last beat was queued, or offered on the egress, before the
  abort completes OK with its whole frame. This holds while ``tx_tready``
  still keeps that beat waiting, and also when the job's record has not yet
  entered the reorder buffer;
* the job on the egress that has not queued its last beat is cut and
  completes ABORTED. Its beats that are queued inside the block but not yet
  offered on the egress are dropped. A beat already offered (``tx_tvalid``
  high, waiting on ``tx_tready``) stays until it is taken, as AXI4-Stream
  requires. If the job has sent at least one beat, its discard beat is the
  next beat on the egress after that;
* every later job of that ring that the encoder has already taken sends no
  beat and completes ABORTED, whether the abort found it waiting for its table
  build, in its payload read or in the core. Its payload is still read in
  full and its columns are encoded and dropped, so its completion is written
  only after that;
* a job of that ring that ended with BAD_DESCRIPTOR or CODE_INVALID keeps its
  status, and one that ended with CODE_ECC_ERROR completes ABORTED.

The cut of the job on the egress is bounded from the cycle in which the APB
write of CONTROL.abort completes (``PREADY`` high). From that cycle on, at
most 8 more data beats of the job leave the egress before its discard beat. If
you hold ``tx_tready`` low across the abort, exactly the offered beat, if
there is one, and then the discard beat leave when ``tx_tready`` returns.

Jobs of other TX rings keep their place in the job order and complete as if
no abort had happened. Their frames follow once the columns of the aborted
jobs ahead of them have been dropped. A read error is judged in the same way
when the job reaches the egress, so a read error of a job in its payload read
never cuts the frame of the job ahead of it.

Faults and recovery
-------------------

Every core RAM word carries even parity per 64-bit slice, and every shared RAM
that holds records, job data or code entries carries SECDED. A core fault is
one of these:

* a parity error in a core's accumulators, decisions, messages or layer
  buffer, during the decode, the post-decode message sweep or the unload;
* a watchdog expiry, when a decode runs WATCHDOG cycles from its start
  without finishing (a WATCHDOG of 0 disables it).

A core fault stops the job without output. Its channel buffer is kept, and the
job is decoded once more on another in-service core from that copy. The copy
moves over the load bus at one column word per cycle into a free buffer of the
target core, or into that core's spare buffer when it has no free one. A core
runs such a copy before any other frame already loaded in its buffers. A job
that completes after a re-decode has bit 21 (retried) set in its completion
entry. A second fault, on the re-decode, completes the job with REPEAT_FAULT.
A code entry that cannot be corrected completes the job with CODE_ECC_ERROR
and is not re-decoded.

The unload reads the decisions of every column again, and the message sweep
runs beside its first pass, so a core fault can also be found after the
decode has ended. It is always found before the job's completion entry is
written, and the job is recovered like any other core fault. The unload stops,
and the job is decoded once more on another core, which writes the output
again. The job then completes with the status of the re-decode and the retried
bit, with REPEAT_FAULT when the fault hit a re-decode, or with NO_CORE when no
other core is in service. The same holds when the fault is found while the
saved copy of a failed frame is written. The re-decode then writes the output
and, if the frame fails again, the saved copy. A fault in the save pass is
re-decoded rather than ignored, so that every saved copy comes from a core
whose RAMs read clean to the end, and software sees one rule for every fault
before the completion entry. Bytes that the stopped unload had written stay in
memory until the re-decode overwrites them, and the rest of a write already
issued is filled with zero bytes.

Each core fault increments the core's count in CORE_FAULTS. When the count
reaches a nonzero FAULT_LIMIT, or when software writes CORE_CMD[11:8], the
core leaves service and IRQ_STATUS[18] is set. A decode already running on
that core when CORE_CMD removes it finishes there and its job completes
normally, without the retried bit. The core then starts no new decode. A job
loaded in another of its buffers is moved to an in-service core by the same
copy, without the retried bit, and a job still loading finishes loading and is
then moved. A core returns to service only through CORE_CMD[3:0]. A job that
still waits for its move when its core returns stays there and is decoded on
that core, and a job that faulted on that core is still decoded on another.

A job that needs a re-decode or a move completes with NO_CORE when no other
core is in service. When no core at all is in service, a line frame waiting
for a buffer is taken to its TLAST and completes with NO_CORE, and new line
frames are dropped as described under Receive jobs.

The spare buffer of each core takes only re-decode copies, that is copies of a
job that has faulted once, also when such a job is moved again because its new
core left service before the re-decode started. A move of a job that has not
faulted waits for a free buffer other than the spare. A re-decode on an
in-service core never needs a further copy, because a second fault completes
it with REPEAT_FAULT, so the spare buffer of every in-service core frees in
bounded time. A faulted job therefore always has a place to go, with any set
of cores out of service, also when every other buffer holds a faulted job or a
moved job that faulted. A buffer is freed when its job's record enters the
reorder buffer. Copies take freed buffers before new frames, so no new frame
is placed while a copy waits for a target. Jobs that wait for a copy are
served in rotation, and a job whose target cores have no buffer for it never
holds back a job that another core can take.

Abort reaches a job in every recovery state. A job waiting for a copy
completes with ABORTED at once, a job being copied completes with ABORTED when
its copy ends, and a re-decode is stopped and completes with ABORTED. Its
buffers are freed in each case. An abort also stops an unload, whether it
writes the output or the saved copy, and the job completes with ABORTED. The
rest of the write already issued is filled with zero bytes, and the record is
written only after every write of the job has its response, so a ring that
reports STOPPED has no write of its jobs outstanding. The output and the saved
copy of such a job are incomplete.

A channel store parity error marks the lanes of its 64-bit slice as erased, is
logged, and the decode continues. The unload reads the channel store as well,
for the counts in the completion entry and for the saved copy. A parity error
found there is logged in the same way and does not stop the job, and its
status is unchanged. The lanes of the slice count as erased positions, not as
corrected bits, and are written as erased in the saved copy. The channel
buffer holds the only copy of the frame, so a re-decode would read the same
word, and an erased slice correctly marks those positions as unknown. A single error in a code entry is corrected,
written back and logged. The other shared RAMs (the reorder buffer, the DMA
engines' buffers and the unload's output queue) read each word once, so a
single error there is corrected in the word read and logged, and nothing is
written back. A double error in a code entry
completes the job with CODE_ECC_ERROR, and in a shared RAM with ECC_ERROR.

The DMA read engine keeps the beats it returns in a return buffer for each
kind of read. An uncorrectable word there is logged (source MEM_DMA), and
the read it belongs to ends as follows.

.. list-table:: Uncorrectable return buffer words
   :header-rows: 1

   * - read
     - result
   * - descriptor
     - the fetch fails as on SLVERR or DECERR: the ring goes to ERROR and
       STATUS[4] is set
   * - RX_MEM frame
     - the job completes ECC_ERROR and is not decoded
   * - first copy of a combined frame
     - the job completes ECC_ERROR and is not decoded. The line frame's beats
       up to TLAST are still taken
   * - TX payload
     - the job completes ECC_ERROR and the frame is cut, as for
       DMA_READ_ERROR

A burst that also got SLVERR or DECERR completes its job DMA_READ_ERROR,
which ranks above ECC_ERROR.

The unload passes every beat it writes, of the output and of the saved copy,
through an output queue of 16 words, which carries SECDED like the write
engine's staging buffers. A single error in a queue word is corrected, so the
job's output is correct and the job completes as it would have. One record is
logged with kind 7 and source 6. A double error completes the job ECC_ERROR,
as an uncorrectable staging buffer word does, and the job's output must not be
trusted. One record is logged with kind 8 and source 6. Both records give the
job's ring and descriptor index, and the queue entry as the address. Later
jobs are not affected.

Every fault event goes to the fault log, which holds 16 records and takes one
event per cycle. Events waiting in the same cycle are taken in this source
order: the dispatcher, cores 0 to 3, the code store, the DMA read engine, the
DMA write engine, the reorder buffer and the unload. A record is stamped with the cycle it
enters the log, so stamps never decrease, and a record can be stamped later
than the fault it reports. Each core has its own queue of four events in front
of the log, which takes up to two events in a cycle, one from the decode or
unload and one from a copy read, in that order. The reorder buffer has a queue
of four events of its own, and its retirement never waits for the log. An
event is lost only when the log is full, when a core's or the reorder
buffer's queue is full, when the code store's queue of pool words is full,
or when a DMA engine or the unload finds a second buffer error before its
first is logged.
Each lost event increments LOG_STATUS[31:16] and sets LOG_STATUS[8], both of
which LOG_POP[1] clears. IRQ_STATUS[16] is set for lost events as well. The
code store reports one event for each pool entry with an error, so a pool
word that finds its queue full counts one lost event for each such entry.
The log records plus LOG_STATUS[31:16] then account for every event.

Every core fault writes one fault log record with the core, the kind
(parity or watchdog), the memory and word address of a parity error, and the
ring and descriptor index of the job. LOG_DATA3[0] is set when the fault hit
a re-decode, so it ended the job with REPEAT_FAULT. Two faults in one cycle
are logged lower core first. Every record of a fault found in a job's data in
a core names the job's ring and descriptor index, also when the unload, the
save pass or a copy reads the channel store word.

LOG_DATA1 gives the kind of event in bits [3:0] and the memory or source in
bits [6:4], with these values. Kinds 5 and 6 are never given, because bus
errors are reported in the completion entry and in STATUS[4], not in the log.

.. list-table:: Fault record kinds (LOG_DATA1[3:0])
   :header-rows: 1

   * - kind
     - event
     - memory or source
   * - 0
     - core parity: a parity error in a core RAM word, found by the decode,
       the post-decode message sweep or the unload
     - 0, 1 or 3
   * - 1
     - watchdog: a decode ran WATCHDOG cycles without finishing. The address
       is 0
     - 0
   * - 2
     - channel store parity: a parity error in a channel store word, read by
       the decode, the unload, the save pass or a copy
     - 2
   * - 3
     - code entry corrected: a single error in a code pool entry
     - 4
   * - 4
     - code entry uncorrectable: a double error in a code pool entry
     - 4
   * - 5
     - DMA read error, never given
     -
   * - 6
     - DMA write error, never given
     -
   * - 7
     - shared RAM corrected: a single error in a reorder buffer, unload output
       queue or DMA engine buffer word
     - 5, 6 or 7
   * - 8
     - shared RAM uncorrectable: a double error in a reorder buffer, unload
       output queue or DMA engine buffer word
     - 5, 6 or 7

.. list-table:: Fault record memory or source (LOG_DATA1[6:4])
   :header-rows: 1

   * - value
     - name
     - RAM or engine
     - kinds
   * - 0
     - accumulators
     - the accumulator RAM of the core in [9:8], which holds the running sum
       and the stored decision of every column. A watchdog record also gives
       0
     - 0, 1
   * - 1
     - messages
     - the check-to-variable message RAM of the core
     - 0
   * - 2
     - channel store
     - the channel buffers of the core, spare buffer included
     - 2
   * - 3
     - layer buffer
     - the layer buffer of the core
     - 0
   * - 4
     - code pool
     - the code pool of the code store, on a read by any of its users, the
       scrubber included
     - 3, 4
   * - 5
     - reorder buffer
     - the record RAM of the reorder buffer
     - 7, 8
   * - 6
     - output queue
     - the unload's output queue, which holds the beats of the output and the
       saved copy on their way to the write engine. The address is the queue
       entry
     - 7, 8
   * - 7
     - DMA engine
     - a buffer of a DMA engine: a return buffer of the read engine
       (descriptor, memory frame, first copy or TX payload) or a staging
       buffer of the write engine (output and saved copy, or completion
       entry)
     - 7, 8

Meeting requests
----------------

The outcome where two requests meet on one resource is fixed as follows.

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - POOL_DATA write into the region of a current or draining generation
     - refused with ``PSLVERR``, the pool is unchanged
   * - CODE_COMMIT while the code's previous generation has jobs in flight
     - refused, CODE_STATUS result 11 (busy), nothing changes
   * - CODE_COMMIT while a validation is running
     - refused with ``PSLVERR``
   * - a write to CODE_GEOM to CODE_WEIGHTS while a validation is running
       (CODE_STATUS[0] set)
     - the write takes effect for the next commit. The running validation
       checks the values that the staging registers held at its CODE_COMMIT
       write
   * - abort and a job completing in the same cycle
     - a job whose record has entered the reorder buffer keeps its status,
       any other completes ABORTED. Either way it completes exactly once
   * - abort of a TX ring while one of its jobs is on the egress and later
       ones are in their table build, payload read or the core
     - the job on the egress is cut and completes ABORTED unless its last
       beat was already queued, and every later job of the ring sends nothing
       and completes ABORTED, as described under Transmit jobs
   * - ring index or configuration write while the ring runs
     - refused with ``PSLVERR``, no change
   * - CONTROL.enable = 1 while the ring is STOPPING or ERROR
     - accepted without error, and CONTROL.enable reads 1, but the ring goes
       on to STOPPED and stays there until you write CONTROL.enable = 1 again
   * - CQ_HEAD write and a completion write
     - both take effect, and the room freed by the head write is used for the
       next entry. No bound is given from the write to that entry's AW
       handshake
   * - software reading an entry by its phase bit and CQ_TAIL
     - an entry can be visible in memory before CQ_TAIL covers it, because
       CQ_TAIL moves after the entry's B response. CQ_HEAD may then be written
       up to the number of entries in flight past CQ_TAIL for a short time
   * - two core faults in one cycle
     - both are logged, the lower core number first, and each job is handled
       on its own
   * - a core fault and an abort of the job's ring in one cycle
     - the job completes ABORTED. A parity fault still counts against the
       core, a watchdog expiry does not
   * - an abort while the job's output or saved copy is written
     - the unload stops and the job completes ABORTED after every write of
       the job has its response. The output and the saved copy are incomplete
   * - a core fault found by the unload, in the output or the save pass
     - the job is re-decoded as for a fault in the decode, and completes with
       the re-decode's status and the retried bit, REPEAT_FAULT or NO_CORE
   * - a re-decode or move copy and a new frame waiting for the same free
       buffer
     - the copy takes the buffer, and the new frame waits
   * - CORE_CMD takes a core out of service while it decodes
     - the decode finishes and its job completes normally, and the other jobs
       loaded on that core are moved
   * - a line frame arriving while its ring is STOPPING
     - dropped and counted. A frame already accepted when the abort is written
       is taken to TLAST and completes ABORTED
   * - code reload with frames of the old generation in flight
     - those frames finish with their own snapshot and report the old
       generation, and new jobs use the new one
   * - a combined frame accepted while first-copy reads of an aborted frame
       are outstanding
     - the old reads complete first and their data is discarded, then the new
       frame's first copy is read
   * - a combined frame with save whose ``addr_save`` equals its ``addr_in``
     - every first-copy read completes before the frame is loaded, and the
       saved copy is written after the decode, so the buffer ends holding the
       merged copy
   * - a frame ends while its descriptor's code is invalidated
     - the code snapshot is taken at dispatch, so a job dispatched before the
       invalidation decodes normally

Interrupts
----------

``irq`` is high while any bit of IRQ_STATUS & IRQ_ENABLE is set. A ring's
completion bit is set when COALESCE[7:0] completion entries have been written
since the bit was last cleared, or when the COALESCE timer expires with at
least one such entry. Clearing the bit restarts the count and the timer. The
timer starts at the first completion counted after the bit was last cleared.
While the bit is set, the count and the timer hold. A completion counts toward
the new count when the B handshake of its entry comes no earlier than three
cycles before the write that clears the bit completes (``PREADY`` high).
``irq`` follows IRQ_STATUS & IRQ_ENABLE one cycle later. IRQ_STATUS[16] is set
for every fault event, also when the log is full and the record is dropped.

Statistics
----------

The block keeps 48-bit event counters for every ring and every core. They
count from reset and wrap to 0 past 2^48 - 1, and software never clears them.
You read them through a snapshot. A write of 1 to STATS_SNAP[0] copies every
counter into the snapshot in the same cycle. Then you select one counter in
STATS_SEL and read its snapshot from STATS_LO and STATS_HI. The snapshot
holds until the next STATS_SNAP write, so the counters of one snapshot are
consistent with each other.

A ring counter counts a completion entry when the completion queue first
accepts it for writing to memory. This covers every completion entry of the
ring, RX and TX, whatever its status. An entry written again after a
completion write error is not counted again. The sums (counters 5 to 7) add the
entry's own fields, which are 0 for a job that was not decoded.

.. list-table:: Ring counters, STATS_SEL[7:4] = ring
   :header-rows: 1

   * - STATS_SEL[3:0]
     - counter
     - counts
   * - 0
     - frames completed
     - every completion entry
   * - 1
     - good frames
     - entries with status OK (decoded good, or TX frame sent)
   * - 2
     - decode failures
     - entries with status DECODE_FAIL
   * - 3
     - CRC errors
     - entries with status CRC_ERROR
   * - 4
     - dropped frames
     - line frames dropped on the ring, the same events as DROPS
   * - 5
     - iterations
     - sum of the entries' iteration counts
   * - 6
     - corrected bits
     - sum of the entries' corrected-bit counts
   * - 7
     - received erasures
     - sum of the entries' erasure counts

.. list-table:: Core counters, STATS_SEL[7:4] = 8 + core
   :header-rows: 1

   * - STATS_SEL[3:0]
     - counter
     - counts
   * - 0
     - frames decoded
     - decodes that the core finished without a fault, also when the job
       later completes with another status (for example DMA_WRITE_ERROR)
   * - 1
     - faults
     - the core's faults, the same events as CORE_FAULTS but without
       saturation

Other STATS_SEL values, counters of cores that the build does not have, and
every counter of a build with ``ENABLE_STATS`` = 0 read 0.

A snapshot contains every event up to and including the cycle in which the
STATS_SNAP write completes (``PREADY`` high), and no later event. A dropped
line frame is an event of the cycle before its first beat is taken. Every event
is counted, also when several counters of one unit, or counters of several
units, count in the same cycle. A completion entry is accepted before its
memory write, so a snapshot taken after CQ_TAIL covers an entry counts that
entry. STATS_LO and STATS_HI show a new snapshot or a new STATS_SEL value from
the next APB access on.

With ``ENABLE_STATS`` = 0 the counters are left out, CAPABILITY[18] reads 0,
STATS_SEL, STATS_LO and STATS_HI read 0, writes to STATS_SNAP and STATS_SEL
are ignored without error, and the corrected-bit count of every completion
entry is 0.
