#!/usr/bin/env python3
# Review case vector builders

"""Vector builders of the paused_line, rob_flip and cq_write_error top-level tests.

gen_top_vectors.py adds REVIEW_BUILDERS to its own table. Run alone from the
repository root for a quick look at one file:
    python3 dv/top/gen_review_vectors.py TEST SEED OUTFILE
"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_top_vectors as top  # noqa: E402

# Line frame that pauses, and the RX_MEM jobs that run during the pause
PAUSED_LINE_CODE = "z64_crc"
PAUSED_MEM_CODE = "z16_mb3"
PAUSED_MEM_JOBS = 6

# Records held behind a two-entry completion queue, the flipped one failing
ROB_FLIP_CODE = "z64_crc"
ROB_FLIP_JOBS = 8
ROB_FLIP_TARGET = 2

# RX_MEM jobs of the ring whose second entry fails and of the ring that keeps running
CQ_ERROR_CODE = "z16_mb3"
CQ_ERROR_RING = 1
CQ_OTHER_RING = 2
CQ_OTHER_JOBS = 4
CQ_LATER_JOBS = 2


def last_status(vec):
    line = next(text for text in reversed(vec.lines) if text.startswith("x "))
    return int(line.split()[1][-2:], 16)


def job_with_status(vec, make, wanted, what):
    """Draw the channel again until the model gives the wanted status."""
    for _ in range(20):
        mark = len(vec.lines)
        frames = vec.frames
        jobs = vec.jobs
        make()
        if last_status(vec) == wanted:
            return

        # Forget the job and its frame
        del vec.lines[mark:]
        vec.frames = frames
        vec.jobs = jobs
    raise AssertionError(f"{what}: no channel gives status {wanted}")


def build_paused_line(vec):
    # Group 0 is the paused line frame, group 1 the RX_MEM jobs posted during the pause
    vec.code(PAUSED_LINE_CODE)
    vec.code(PAUSED_MEM_CODE)
    job_with_status(vec, lambda: vec.line_job(PAUSED_LINE_CODE, 0, flip=0.005, group=0),
                    top.ST_OK, "paused line frame")
    for index in range(PAUSED_MEM_JOBS):
        job_with_status(vec, lambda: vec.mem_job(PAUSED_MEM_CODE, 1, flip=0.01 * (index % 3),
                                                 whole=index % 2 == 1, max_iter=12, group=1),
                        top.ST_OK, f"RX_MEM job {index}")


def build_rob_flip(vec):
    # Even jobs fail to decode, odd jobs decode, so the target record holds DECODE_FAIL
    vec.code(ROB_FLIP_CODE)
    for index in range(ROB_FLIP_JOBS):
        failing = index % 2 == 0
        job_with_status(vec, lambda: vec.line_job(ROB_FLIP_CODE, 0, flip=0.12 if failing else 0.005,
                                                  max_iter=8, et=True, save=failing),
                        top.ST_DECODE_FAIL if failing else top.ST_OK, f"rob_flip job {index}")


def build_cq_write_error(vec):
    # Group 0 is the failing ring, group 1 runs beside its error, group 2 after it
    vec.code(CQ_ERROR_CODE)
    for _ in range(2):
        vec.mem_job(CQ_ERROR_CODE, CQ_ERROR_RING, flip=0.01, group=0)
    for _ in range(CQ_OTHER_JOBS):
        vec.mem_job(CQ_ERROR_CODE, CQ_OTHER_RING, flip=0.01, group=1)
    for _ in range(CQ_LATER_JOBS):
        vec.mem_job(CQ_ERROR_CODE, CQ_OTHER_RING, flip=0.01, group=2)


REVIEW_BUILDERS = {
    "paused_line": build_paused_line,
    "rob_flip": build_rob_flip,
    "cq_write_error": build_cq_write_error,
}


def main():
    if len(sys.argv) != 4 or sys.argv[1] not in REVIEW_BUILDERS:
        print(__doc__)
        print("tests: " + " ".join(REVIEW_BUILDERS))
        return 2
    top.BUILDERS.update(REVIEW_BUILDERS)
    return top.main()


if __name__ == "__main__":
    sys.exit(main())
