#!/usr/bin/env python3
# Output queue flip and write back-pressure vectors

"""Vector builders of the output queue flip and unload back-pressure tests.

gen_top_vectors.py adds UNLOAD_QUEUE_BUILDERS to its own table. Run alone from
the repository root for a quick look at one file:
    python3 dv/top/gen_unload_queue_vectors.py TEST SEED OUTFILE
"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_top_vectors as top  # noqa: E402

LINE_RING = 0
MEM_RING = 1
CODE = "z64_crc"
LONG_CODE = "z64_e512"

# Job pairs of each flip phase, which stops flipping at its first record
FLIP_PAIRS = 2
LATER_JOBS = 2

# Back-pressure groups: long outputs with a fixed iteration count, so that
# the cores finish together and their outputs fill the queue
WAVE_PAIRS = 2
WAVE_ITERATIONS = 4
ABORT_JOBS = 2
ABORT_MEM_JOBS = 4
SAVE_FLIP = 0.08
SAVE_ITERATIONS = 2


def pair(vec, group, index, name=CODE, **options):
    """One line job and one RX_MEM job, whole codeword output on every other pair."""
    whole = index % 2 == 1
    vec.line_job(name, LINE_RING, group=group, whole=whole, **options)
    vec.mem_job(name, MEM_RING, group=group, whole=not whole, **options)


def build_unload_queue_flips(vec):
    # Group 0 takes single flips, group 1 double flips, group 2 runs after
    # them. The failing jobs' saved copies fill the queue while the write data
    # is held.
    vec.code(CODE)
    vec.code(LONG_CODE)
    for group in (0, 1):
        for index in range(FLIP_PAIRS):
            failed_save_job(vec, group)
            failed_save_job(vec, group, memory=True)
            pair(vec, group, index, flip=0.01)
    for index in range(LATER_JOBS):
        pair(vec, 2, index, flip=0.01)


def failed_save_job(vec, group, memory=False, allow_abort=False):
    """Job of the long code that fails and saves its channel copy (256 beats)."""
    options = dict(group=group, flip=SAVE_FLIP, max_iter=SAVE_ITERATIONS, et=False, whole=True,
                   save=True, allow_abort=allow_abort)
    if memory:
        job = vec.mem_job(LONG_CODE, MEM_RING, **options)
    else:
        job = vec.line_job(LONG_CODE, LINE_RING, **options)
    expect = next(line for line in reversed(vec.lines) if line.startswith("x "))
    assert int(expect.split()[1][-2:], 16) != top.ST_OK, f"job {job}: the frame decodes"
    return job


def build_unload_backpressure(vec):
    # Group 0: short line and RX_MEM jobs, then long ones that decode for the
    # same time. Group 1: failing line jobs with a saved copy on the ring that
    # the test aborts, beside RX_MEM jobs. Group 2 runs after the ring is
    # enabled again.
    vec.code(CODE)
    vec.code(LONG_CODE)
    for index in range(WAVE_PAIRS):
        pair(vec, 0, index, flip=0.01, max_iter=WAVE_ITERATIONS, et=False)
    for index in range(WAVE_PAIRS):
        pair(vec, 0, index, LONG_CODE, flip=0.001, max_iter=WAVE_ITERATIONS, et=False)
    for _ in range(ABORT_JOBS):
        failed_save_job(vec, 1, allow_abort=True)
    for index in range(ABORT_MEM_JOBS):
        vec.mem_job(CODE, MEM_RING, group=1, flip=0.01, whole=index % 2 == 0)
    for index in range(LATER_JOBS):
        pair(vec, 2, index, flip=0.01)


UNLOAD_QUEUE_BUILDERS = {
    "unload_queue_flips": build_unload_queue_flips,
    "unload_backpressure": build_unload_backpressure,
}


def main():
    if len(sys.argv) != 4 or sys.argv[1] not in UNLOAD_QUEUE_BUILDERS:
        print(__doc__)
        print("tests: " + " ".join(UNLOAD_QUEUE_BUILDERS))
        return 2
    top.BUILDERS.update(UNLOAD_QUEUE_BUILDERS)
    return top.main()


if __name__ == "__main__":
    sys.exit(main())
