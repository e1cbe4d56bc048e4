Reference model
===============

The reference model is a Python 3 package, ``crn_model`` in ``dv/model/``,
built on NumPy. It implements the decoding rule of the interface
specification (section Decoding rule) bit-exactly per iteration, the encoder
with CRC-32 and rate matching, and the receive and unload path at transaction
level. Every expected value in the testbenches comes from it. It never reads
the RTL.

You need Python 3.11 or later and the packages in
``dv/model/requirements.txt`` (NumPy, and galois for the code checks):

.. code-block:: sh

   python3 -m pip install -r dv/model/requirements.txt

Package contents
----------------

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``code``
     - ``Code`` (parameters and entries), the validator, the code file reader
       and writer, the parity-check matrix and a 4-cycle test
   * - ``decoder``
     - the layered Gallager-E decoder, vectorized over lanes and frames
   * - ``encoder``
     - CRC-32 insertion, the dual-diagonal parity chain, rate matching and
       egress beats
   * - ``txn``
     - de-rate-matching of line beats, ARQ merge, column-word images, output
       packing, CRC check, corrected-bit count, expected completions, and the
       descriptor and completion entry byte layouts
   * - ``colorder``
     - stall prediction and the in-layer column order search
   * - ``construct``
     - base matrix construction used by the code generator
   * - ``vectors``
     - the decoder-core vector writer
   * - ``transmit``
     - TX payload buffers, the galois and zlib check of an egress frame, ARQ
       merge case counts, statistics counter sums and code variants for
       reload tests

The decoder processes each layer as one step. It gathers V, the stored
decision bit and the channel value of every entry at lane (i + s) mod Z, so
every read sees V as it was before the layer, and then scatters the results
back. This is the sequential layered rule, which the hardware must reproduce
whatever its pipelining. ``decode_batch`` decodes many frames at once and
freezes each frame at its own stop iteration.

Two counts are defined by the model where the specification leaves the unit
open:

* The changed-decision count of an iteration counts (entry, lane) pairs, so a
  position of a degree-3 column can count up to three times per iteration.
* Both erased in an ARQ merge gives an erased position with the
  retransmission's hard bit.

Code files
----------

The team's codes are text files in ``dv/tests/cases/``, one code per file
with the suffix ``.code``. Text after ``#`` is a comment. Every other line is
a key and its values:

.. list-table::
   :header-rows: 1

   * - key
     - values
   * - ``name``
     - code name
   * - ``z``, ``nb``, ``mb``
     - Z, n_b and m_b
   * - ``s``, ``p``
     - shortened and punctured positions
   * - ``crc``
     - 1 when positions K - S - 32 to K - S - 1 carry the CRC-32
   * - ``weights``
     - 16 weights, 0 to 3, for iterations 0 to 15 and later
   * - ``base``
     - first pool entry of the code's region
   * - ``layer``
     - one line per layer, layer 0 first, each entry as ``column:shift`` in
       the order the decoder processes them

The end-of-layer flag is not written, because it is implied by the line. A
``layer`` line with entries ``3:17 0:5`` becomes the entry words
``0x0000_0883`` and ``0x0000_8280``.

All the codes are written by ``dv/model/make_codes.py`` from fixed seeds, and
the generator validates each one and reports its predicted stalls. Edit the
generator, then run it from the repository root:

.. code-block:: sh

   python3 dv/model/make_codes.py

.. list-table:: Team codes
   :header-rows: 1

   * - code
     - Z
     - n_b x m_b
     - entries
     - S, P, CRC
     - purpose
   * - ``uc1``
     - 256
     - 128 x 24
     - 480
     - 0, 0, off
     - use case 1, rate 13/16, every row degree 20, no 4-cycle, zero
       predicted stalls
   * - ``z16_mb3``
     - 16
     - 10 x 3
     - 24
     - 0, 0, off
     - smallest Z and m_b, row degree 7
   * - ``z20_shift19``
     - 20
     - 14 x 4
     - 35
     - 0, 20, on
     - Z not a power of two, most shifts Z - 1 and x = 19
   * - ``mb32_e640``
     - 16
     - 128 x 32
     - 640
     - 16, 32, on
     - largest m_b, n_b and entry count, row degree 20, a column of degree 8
   * - ``z24_adjacent``
     - 24
     - 18 x 8
     - 56
     - 0, 0, off
     - column 0 in every layer, last in even layers and first in odd ones,
       so it meets the next layer at the shortest distance
   * - ``z32_short_crc``
     - 32
     - 12 x 4
     - 29
     - K - 40, 0, on
     - largest S with CRC (8 payload bits)
   * - ``z32_short_all``
     - 32
     - 12 x 4
     - 29
     - K, 0, off
     - every information position shortened, empty output
   * - ``z32_limits``
     - 32
     - 12 x 4
     - 29
     - K - 40, N - K, on
     - largest S with CRC and every parity position punctured
   * - ``z32_punct_max``
     - 32
     - 12 x 4
     - 29
     - 0, N - K, off
     - largest P without shortening, every parity position punctured
   * - ``z64_crc``
     - 64
     - 24 x 6
     - 73
     - 64, 64, on
     - general code with CRC
   * - ``z64_e512``
     - 64
     - 128 x 32
     - 512
     - 0, 0, on
     - Z = 64 with a table build (512 entries) longer than a 128-beat frame
   * - ``z16_kb5``
     - 16
     - 8 x 3
     - 21
     - 0, 0, off
     - fewest information columns that the code rules allow (n_b = m_b + 5),
       because layers 0 and m_b - 1 get only two parity entries and every
       layer needs seven entries in distinct columns

Every code has its own pool region, so all of them can be resident at once,
and ``mb32_e640`` ends exactly at the last pool entry. Every code has the
weight table 2 2 1 1 1 1 1 1 0 0 0 0 0 0 0 0. At weight 1
two channel errors at the same lane of neighbouring parity columns are stuck,
because each sees one check against the channel and one zero message. Weight
0 from iteration 8 on lets the check messages overrule the channel and clears
that pattern. It can also drain the messages of a frame with many residual
errors, which then falls back towards the channel bits, so the choice was made
by Monte Carlo at ten iterations.

Decoder-core vectors
--------------------

``dv/model/gen_core_vectors.py`` writes one folder per case and a list of
case names, from fixed seeds:

.. code-block:: sh

   python3 dv/model/gen_core_vectors.py --out build/vectors --check

With ``--check`` every case is read back, its line formats are checked and it
is decoded again from the files alone. ``--only NAME`` writes one case. The
whole set takes about 5 seconds and 3 MB.

.. list-table:: Vector files
   :header-rows: 1

   * - file
     - lines
     - content
   * - ``cases.txt``
     - one per case
     - case folder names
   * - ``code.hex``
     - 8 + entries, 8 hex digits
     - 0 Z, 1 n_b, 2 m_b, 3 entry count, 4 S, 5 P, 6 flags (bit 0 CRC),
       7 weights (table entry t at bits 2t+1:2t), then the 26-bit entry words
       in processing order
   * - ``frame.hex``
     - n_b, 128 hex digits
     - column j as {erase[255:0], hard[255:0]}, lane i at bit i of each half,
       lanes at or above Z zero
   * - ``expect.hex``
     - T x n_b, 64 hex digits
     - line t x n_b + j holds the stored decision bits of column j after
       iteration t
   * - ``result.hex``
     - 6 + 2T, 8 hex digits
     - 0 maximum iterations, 1 early termination, 2 executed iterations T,
       3 converged, 4 unsatisfied count of the last iteration, 5 entries per
       iteration times T, then for each iteration t the unsatisfied count
       (word 6 + 2t) and the changed-decision count (word 7 + 2t)

The frames are the channel after de-rate-matching. Transmitted positions are
flipped and erased at the case's rates, shortened positions are hard 0 and not
erased, and punctured positions are hard 0 and erased. Every team code is
covered with early termination on and off at two noise levels. The other
cases are a weight table that changes every iteration (three cases), two
all-erasure frames, two mostly erased frames, two frames that do not
converge, an error-free frame that stops after one iteration, a single
iteration, 255 iterations, and the use case 1 code at ten fixed iterations
(three frames), with early termination, and failing.

Column-order tool
-----------------

The check pipeline reads a column again without a stall only when the
column's previous write has cleared. With T = 10, a column at place a of
layer l and place b of layer l + k (k counted across the iteration boundary)
costs no stall when b >= a + T - D, where D is the sum of the degrees of the
layers strictly between them. The tool predicts stalls in two ways. The static
estimate sums max(0, a + T - D - b) over consecutive reads of every column for
one iteration. The timeline estimate runs one frame cycle by cycle: the first
phase reads one entry per cycle unless the column is pending, the second
phase of a layer starts after its first phase and after the previous layer's
second phase, and the column clears T cycles after the entry's nominal slot.
Stalls are reported by layer distance.

.. code-block:: sh

   python3 dv/model/column_order.py dv/tests/cases/uc1.code --keep
   python3 dv/model/column_order.py CODE --write NEW.code

The search sorts each layer so that columns read again soon come first and
columns read in the layer before come last, then swaps pairs inside a layer
while the static estimate does not rise. For ``uc1`` it predicts zero stalls
per frame at ten iterations. Its information columns are spread with a row
stride of 5, so no information column appears in two layers less than four
apart, and only the parity chain meets the next layer. Codes with layers of
fewer than T entries cannot avoid stalls at distance 1.

Transaction-level functions
---------------------------

``txn.expected_line_decode`` takes the TDATA and TUSER words of a line frame,
de-rate-matches them (or returns LENGTH_ERROR when the beat count is not
ceil(E/64)), merges a first copy when given one, decodes and returns the
expected completion fields and output buffer. ``txn.expected_decode`` starts
from a channel copy instead, as for a memory frame. ``txn.completion_entry``
and ``txn.pack_completion`` build the 32-byte completion entry, and
``txn.pack_descriptor`` the 32-byte descriptor. The core number and the
re-decode flag are not predicted. The erased-position field counts erased
transmitted positions of the channel copy after combining, and the byte count
is the padded output length.

``txn.expected_memory_decode`` does the same from the column-word image of an
RX_MEM frame, and ``txn.expected_encode`` gives the TDATA words of a TX job
from the bytes of its payload buffer. The validator takes the build's
``LANES`` as an argument (256 by default) for reduced builds.

``txn.unload_slice_counts`` gives the corrected and erased counts of a
completion entry when the unload finds a channel store parity error
(interface specification, Faults and recovery): the lanes of the slice count
as erased positions, and no longer as corrected bits, while the status and
the output keep the decode's values. Lanes of positions that are not
transmitted (shortened or punctured) change neither count. The expected
completion keeps the decoded codeword in its ``bits`` field for this, and
``txn.slice_lanes`` lists the lanes of a slice, 32 per slice as the
``save_fault`` test takes them.

``admission.line_admission`` decides whether a line frame is accepted from
the state of its ring when the first beat arrives: the ring type and state,
PRODUCER and CONSUMER, the jobs in flight against the 32 reorder entries of
the ring, and the number of cores in service. A posted descriptor counts from
the PRODUCER write that covers it, whether or not the block has fetched it.
``admission.AdmissionModel`` keeps that state for every ring and counts the
drops, and the vector generator runs every frame through it, so a test that
means a frame to be accepted or dropped fails to generate when the rule
disagrees.

Transmit and statistics functions
---------------------------------

``transmit.payload_image`` lays out a TX payload buffer with random bits past
the payload, so a test shows that the encoder reads only K - S bits
(K - S - 32 with CRC). ``transmit.galois_check`` takes the TDATA words of an
egress frame and checks them against H over GF(2) with galois. Shortened
positions are known zeros, and where positions are punctured it checks that
some completion of them satisfies H, by comparing the rank of H over the
punctured columns with and without the syndrome of the known ones. It checks
the CRC-32 field with zlib when the field and the payload are transmitted.
``transmit.variant_code`` keeps a code's geometry and parity part and draws
new information shifts and weights, so two versions of one code id decode
and encode differently. ``transmit.ring_counters`` sums the ring counters of
the statistics block from completion entries.

Self-test
---------

``python3 dv/model/selftest.py`` runs in under 15 seconds and ends with
``N passed, M failed``. It breaks every validation rule once, checks every
team code's H and its rank with galois (the rank only for N up to 4,096),
checks encoded codewords against H with galois and their CRC field with
zlib, compares the decoder with an independent scalar implementation
iteration by iteration (including a weight table that changes every
iteration), decodes noisy frames, checks that all-erasure frames never
converge, checks the counts after a channel store parity error found by the
unload, and round-trips the transaction functions and file formats.

Monte Carlo
-----------

``make montecarlo`` runs ``dv/model/montecarlo.py``, which sends random
codewords of the use case 1 code through a binary symmetric channel (the OOK
direct-detection link with hard decisions) at several crossover
probabilities, decodes ten iterations without early termination, and writes a
table of frame and bit error rates over the information bits. ``--erase``
adds fades as random erasures, ``--frames`` sets the frames per point. It is
not part of CI.

.. list-table:: Results file columns
   :header-rows: 1

   * - column
     - meaning
   * - ``p``, ``erase``
     - crossover and erasure probability
   * - ``frames``, ``frame_errors``, ``not_converged``, ``bit_errors``
     - counts over the point
   * - ``FER``, ``BER``
     - information frame and bit error rates
   * - ``mean_iterations``
     - executed iterations per frame
