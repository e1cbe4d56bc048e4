Protocol models
===============

Two Murphi models check the job protocol and the check pipeline at the
smallest sizes where requests collide. ``make model`` builds them with rumur,
compiles the generated C with ``-O2 -mcx16`` and runs every configuration
below. It runs outside CI because the largest configuration takes minutes.
Idle fields are undefined so that equivalent states merge, and cores and rings
are symmetric (scalarsets).

Job protocol
------------

``dv/murphi/jobs.m`` models two rings, two cores with two channel buffers
each, one spare channel buffer, two reorder entries per ring and two jobs per
ring. A job is created only with a free reorder entry of its own ring, takes a
free buffer of an in-service core, decodes, and either succeeds or faults. A
faulted job is copied to a buffer of another in-service core, or to the spare
buffer when no such buffer is free, and is decoded once more. A second fault
completes it with REPEAT_FAULT. A core leaves service at its fault limit or on
a software command, and a frame loaded in a core that left service is moved by
the same copy. A job that needs another core while none is in service
completes with NO_CORE. An abort completes every job at a safe point (waiting
for a buffer, loaded, faulted or parked) with ABORTED. The head of each ring
retires in order.

The model checks that every job completes exactly once and in ring order, that
every buffer holds exactly the job that points at it, that a ring never holds
more jobs than its reorder entries, and that the protocol never deadlocks (a
state with jobs outstanding and no rule enabled).

These decisions were needed to make it pass, and the specification states
them:

* A copy frees its source buffer at once, so a faulted job never waits on its
  own buffer.
* A spare channel buffer is needed. Without it (``jobs_without_spare``) the
  model finds the deadlock where every buffer holds a job that faulted once and
  each waits for a free buffer on another core.
* Copies take a freed buffer before new frames, and a core runs a re-decode
  before its other loaded frame.
* NO_CORE is given both to a frame waiting for a buffer and to a copy when no
  other core is in service.

The model leaves out completion-queue backpressure, DMA errors, code
generations, the difference between line and memory frames, and the watchdog,
which behaves like a fault. Loading and unloading are single steps, because the
load bus is arbitrated per column word and never blocks one source behind
another.

Check pipeline
--------------

``dv/murphi/pipe.m`` models the first and second phase cycle by cycle for a
code of three layers of two entries over three columns, every column order of
that size, a read pipeline of two stages, a write pipeline of two stages, a
layer buffer of three entries and two iterations. A bubble in the first phase
stands for a stall of another cause. The column scoreboard sets a pending bit
at the read and clears it at the write, and the first phase stalls on a
pending column and when the layer buffer could overflow. The second phase
takes a layer only when all of its entries are in the layer buffer, and the
first layer of an iteration waits for the previous stop decision. After the
stop decision the model may stop, discarding the speculative work of the next
iteration.

Each column carries a count of completed writes, and every read must see the
count that the sequential layered schedule gives, so the model checks that the
pipelined decoder is equal to the sequential one. It also checks that the
second phase uses the layer's own iteration tag, that nothing stays pending
after a stop, and that memory then holds exactly the stopped iteration.

The model leaves out data values (the write count stands for them), the
message word port and the real pipeline depths of the RTL.

Results
-------

.. list-table::
   :header-rows: 1

   * - configuration
     - expected
     - result (``make model``)
   * - ``jobs_full``: abort and core removal, three faults (192 s on 8 cores)
     - no error
     - no error, 5,095,822 states
   * - ``jobs_no_abort``: core removal, four faults
     - no error
     - no error, 930,263 states
   * - ``jobs_no_abort_no_remove``: four faults
     - no error
     - no error, 76,354 states
   * - ``jobs_without_spare``: as above without the spare buffer
     - deadlock
     - deadlock found, 20,440 states
   * - ``pipe``
     - no error
     - no error, 23,265 states
   * - ``pipe_without_tag``: second phase uses the current iteration
     - tag assertion
     - found, 5,108 states
   * - ``pipe_without_scoreboard``: no stall on a pending column
     - stale read
     - found, 843 states

Each counterexample has a test. The missing layer tag is the case of the core
vectors whose weight table changes every iteration, the missing scoreboard is
the case of the core vectors with the same column in consecutive layers, and
the deadlock without a spare buffer is a top-level fault-recovery test that
will exist once re-decode is built.
