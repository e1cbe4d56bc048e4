#!/usr/bin/env python3
# Commit bound and TX abort discard vector builders

"""gen_top_vectors.py adds BOUNDS_BUILDERS to its own table.

commit_under_traffic: line frames on ring 0, RX_MEM jobs on rings 1 and 2
and TX jobs on rings 4 and 5, all of one small code, in 12 waves that the
test posts ring by ring (it posts the TX jobs again until its last commit).
The code is recommitted with the same content while they run, so every
expected entry leaves the generation to the test, which judges it from the
commit times it measures.

tx_abort_discard: round r is group r, job A with a long frame and job B on
TX ring 4 (TDEST 1), then job C on TX ring 5 (TDEST 6). Ring 4 is aborted
while A is on the egress, so A and B complete ABORTED and C completes OK.
"""

from gen_tx_vectors import checker_line, tx_job

LINE_RING = 0
MEM_RINGS = (1, 2)
TX_RINGS = (4, 5)
TX_TDESTS = (2, 3)
COMMIT_CODE = "z16_kb5"
WAVES = 12
LINE_PER_WAVE = 8
MEM_PER_WAVE = 4
TX_PER_WAVE = 8
MASK_GENERATION = ((1 << 8) - 1) << 20

ABORT_RING = 4
ABORT_TDEST = 1
OTHER_RING = 5
OTHER_TDEST = 6
ABORT_ROUNDS = 9
ST_ABORTED = 11
LONG_CODE = "z64_e512"
BEHIND_CODES = ("z64_crc", "z16_mb3")
OTHER_CODES = ("z16_mb3", "z64_crc")


def free_generation(vec, job):
    """Leave a job's generation unchecked by the entry compare."""
    start = vec.lines.index(next(line for line in vec.lines if line.startswith(f"job {job} ")))
    fields = vec.lines[start].split()
    fields[5] = "0"
    vec.lines[start] = " ".join(fields)
    _, expect, mask = vec.lines[start + 2].split()
    value = int(mask, 16) & ~MASK_GENERATION
    vec.lines[start + 2] = f"x {expect} {value:064x}"


def build_commit_under_traffic(vec):
    # Two-beat frames and short decodes, so that jobs start and complete in most cycles
    checker_line(vec)
    vec.code(COMMIT_CODE)
    for wave in range(WAVES):
        for index in range(max(LINE_PER_WAVE, MEM_PER_WAVE, TX_PER_WAVE)):
            if index < LINE_PER_WAVE:
                job = vec.line_job(COMMIT_CODE, LINE_RING, flip=0.02 * (index % 3),
                                   erase=0.02 * (index % 2), max_iter=int(vec.rng.integers(1, 8)),
                                   whole=index % 2 == 1, group=wave)
                free_generation(vec, job)
            if index < MEM_PER_WAVE:
                job = vec.mem_job(COMMIT_CODE, MEM_RINGS[index % 2], flip=0.01 * (index % 3),
                                  erase=0.03, max_iter=int(vec.rng.integers(1, 8)), group=wave)
                free_generation(vec, job)
            if index < TX_PER_WAVE:
                job, _, _ = tx_job(vec, COMMIT_CODE, TX_RINGS[index % 2], group=wave,
                                   tdest=TX_TDESTS[index % 2])
                free_generation(vec, job)


def build_tx_abort_discard(vec):
    checker_line(vec)
    for index in range(ABORT_ROUNDS):
        tx_job(vec, LONG_CODE, ABORT_RING, group=index, tdest=ABORT_TDEST, allow_abort=True,
               status=ST_ABORTED)
        tx_job(vec, BEHIND_CODES[index % len(BEHIND_CODES)], ABORT_RING, group=index,
               tdest=ABORT_TDEST, allow_abort=True, status=ST_ABORTED)
        tx_job(vec, OTHER_CODES[index % len(OTHER_CODES)], OTHER_RING, group=index,
               tdest=OTHER_TDEST)


BOUNDS_BUILDERS = {
    "commit_under_traffic": build_commit_under_traffic,
    "tx_abort_discard": build_tx_abort_discard,
}
