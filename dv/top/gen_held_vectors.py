#!/usr/bin/env python3
# TX abort with a held last beat: vector builder

"""gen_top_vectors.py adds HELD_BUILDERS to its own table.

Round r of tx_abort_held is group r: job A and job B on TX ring 4 (TDEST 1)
and job C on TX ring 5 (TDEST 6). A is the frame whose last beat waits on
the egress when ring 4 is aborted, B is taken by the encoder behind it and
must complete ABORTED without a beat, and C must complete OK with its whole
frame. A may complete ABORTED only when the abort comes before its last
beat is offered, so it carries allow_abort; the test judges that case from
the cycles it measures.
"""

from gen_tx_vectors import checker_line, tx_job

HELD_RING = 4
OTHER_RING = 5
HELD_TDEST = 1
OTHER_TDEST = 6
HELD_ROUNDS = 16
ST_ABORTED = 11
A_CODES = ("z64_crc", "z64_e512")
B_CODES = ("uc1", "z64_crc", "z64_e512")
C_CODES = ("z16_mb3", "z64_crc")


def build_tx_abort_held(vec):
    checker_line(vec)
    for index in range(HELD_ROUNDS):
        tx_job(vec, A_CODES[index % len(A_CODES)], HELD_RING, group=index, tdest=HELD_TDEST,
               allow_abort=True)
        tx_job(vec, B_CODES[(index + index // 4) % len(B_CODES)], HELD_RING, group=index,
               tdest=HELD_TDEST, allow_abort=True, status=ST_ABORTED)
        tx_job(vec, C_CODES[index % len(C_CODES)], OTHER_RING, group=index, tdest=OTHER_TDEST)


HELD_BUILDERS = {
    "tx_abort_held": build_tx_abort_held,
}
