#!/usr/bin/env python3
# Return buffer, write error and descriptor fetch vectors

"""Vector builders of the return buffer flip, write error byte count and
descriptor fetch error tests.

gen_top_vectors.py adds ERRORS_BUILDERS to its own table. Run alone from the
repository root for a quick look at one file:
    python3 dv/top/gen_errors_vectors.py TEST SEED OUTFILE
"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_top_vectors as top  # noqa: E402
from gen_faults2_vectors import arq_job  # noqa: E402
from gen_tx_vectors import checker_line, tx_job  # noqa: E402

LINE_RING = 0
MEM_RING = 1
TX_RING = 4
TX_DEST = 3
CODE = "z64_crc"
PAYLOAD_CODE = "z64_e512"
RESP_SLVERR = 2
RESP_DECERR = 3

# Jobs of each flip phase; a phase stops flipping at its first record, and
# the jobs after that run clean
FLIP_JOBS = 24
FIRST_COPY_RATE = 0.02
LATER_JOBS = 4
DESC_JOBS = 6
HOLD_RING = 2
HOLD_JOBS = 12
HOLD_ITERATIONS = 60
WAITING_JOBS = 3


def job_lines(vec, job):
    """Index of a job's first vector line."""
    return vec.lines.index(next(line for line in vec.lines if line.startswith(f"job {job} ")))


def write_error(vec, job, resp, tail_only=False):
    """Answer the job's output write with an error; the entry keeps the decode fields.

    The byte count stays the model's padded output length, because the job
    issued those writes whatever their responses were.
    """
    start = job_lines(vec, job)
    expect, mask = (int(field, 16) for field in vec.lines[start + 2].split()[1:3])
    out_addr, nbytes = vec.lines[start + 3].split()[1:3]
    out_addr, nbytes = int(out_addr, 16), int(nbytes)
    assert nbytes > 0 and nbytes == expect >> 192 & 0xFFFFFFFF, f"job {job}: no output to fail"
    expect = expect & ~0xFF | top.ST_DMA_WRITE_ERROR
    vec.lines[start + 2] = f"x {expect:064x} {mask:064x}"

    # The memory model stores nothing of an error burst, so no output is expected
    end = start + 4
    while not vec.lines[end].startswith("s "):
        end += 1
    vec.lines[start + 3:end] = [f"o {out_addr:012x} 0"]
    first = out_addr + nbytes - 32 if tail_only else out_addr
    vec.lines.append(f"r {first:012x} {out_addr + nbytes - 1:012x} {resp} 1")
    return job


def build_first_copy_flips(vec):
    # Group 0 takes single flips, group 1 double flips, group 2 runs after them
    vec.code(CODE)
    for group in (0, 1):
        for _ in range(FLIP_JOBS):
            arq_job(vec, CODE, LINE_RING, group=group, flip_first=FIRST_COPY_RATE)
    for _ in range(LATER_JOBS):
        arq_job(vec, CODE, LINE_RING, group=2, flip_first=FIRST_COPY_RATE)
        vec.line_job(CODE, LINE_RING, flip=0.01, group=2)


def build_tx_payload_flips(vec):
    checker_line(vec)
    vec.code(PAYLOAD_CODE)
    for group in (0, 1):
        for _ in range(FLIP_JOBS):
            tx_job(vec, PAYLOAD_CODE, TX_RING, group=group, tdest=TX_DEST)
    for _ in range(LATER_JOBS):
        tx_job(vec, PAYLOAD_CODE, TX_RING, group=2, tdest=TX_DEST)


def build_write_error_bytes(vec):
    # Good, failed, whole codeword and saved frames on both receive types,
    # each followed by a clean job of the same ring
    vec.code(CODE)
    cases = [
        (RESP_SLVERR, {"flip": 0.01}, False),
        (RESP_SLVERR, {"flip": 0.01, "whole": True}, True),
        (RESP_SLVERR, {"flip": 0.12, "max_iter": 6, "save": True}, False),
        (RESP_DECERR, {"flip": 0.02, "erase": 0.03}, False),
    ]
    for resp, options, tail_only in cases:
        write_error(vec, vec.line_job(CODE, LINE_RING, **options), resp, tail_only)
        vec.line_job(CODE, LINE_RING, flip=0.01)
        write_error(vec, vec.mem_job(CODE, MEM_RING, **options), resp, tail_only)
        vec.mem_job(CODE, MEM_RING, flip=0.01)


def build_desc_fetch_consumer(vec):
    # Group 0 on an RX_MEM ring, group 1 on a TX ring; the test fails one
    # descriptor slot of each. Group 2 takes every core buffer with long
    # decodes on another RX_MEM ring while group 3 fails a fetch on the first.
    checker_line(vec)
    vec.code(CODE)
    for index in range(DESC_JOBS):
        vec.mem_job(CODE, MEM_RING, flip=0.01, whole=index % 2 == 1, group=0)
    for _ in range(DESC_JOBS):
        tx_job(vec, CODE, TX_RING, group=1, tdest=TX_DEST)
    for _ in range(HOLD_JOBS):
        vec.mem_job(CODE, HOLD_RING, flip=0.01, max_iter=HOLD_ITERATIONS, et=False,
                    whole=True, group=2)
    for _ in range(WAITING_JOBS):
        vec.mem_job(CODE, MEM_RING, flip=0.01, group=3)


ERRORS_BUILDERS = {
    "first_copy_flips": build_first_copy_flips,
    "tx_payload_flips": build_tx_payload_flips,
    "write_error_bytes": build_write_error_bytes,
    "desc_fetch_consumer": build_desc_fetch_consumer,
}


def main():
    if len(sys.argv) != 4 or sys.argv[1] not in ERRORS_BUILDERS:
        print(__doc__)
        print("tests: " + " ".join(ERRORS_BUILDERS))
        return 2
    top.BUILDERS.update(ERRORS_BUILDERS)
    return top.main()


if __name__ == "__main__":
    sys.exit(main())
