#!/usr/bin/env python3
# Throughput vectors of the transmit path and of memory frames

"""Vector builders of the back-to-back TX, TX abort overlap and memory-fed
use case 1 tests.

gen_top_vectors.py adds PERF_BUILDERS to its own table. Run alone from the
repository root for a quick look at one file:
    python3 dv/top/gen_perf_vectors.py TEST SEED OUTFILE
"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_top_vectors as top  # noqa: E402
from crn_model import txn  # noqa: E402
from crn_model.encoder import to_beats, transmitted_mask  # noqa: E402
from gen_tx_vectors import checker_line, combine_job, merge_pattern, tx_job  # noqa: E402
from gen_unload_vectors import mem_job_kept  # noqa: E402

TX_RING = 4
MEM_RING = 1
B2B_FRAMES = 6
ALTERNATE_CODES = ("uc1", "z64_crc")
ALTERNATE_FRAMES = 8
ROTATE_CODES = ("uc1", "z64_e512", "z16_mb3")
ROTATE_FRAMES = 9
OVERLAP_FIRST = 6
OVERLAP_SECOND = 2
MEM_FRAMES = 16
LINE_RING = 0
SHARED_COMBINED = 6
SHARED_MEMORY = 8
SHARED_MERGE_RATE = 0.01


def build_tx_b2b(vec):
    checker_line(vec)
    for _ in range(B2B_FRAMES):
        tx_job(vec, "uc1", TX_RING, tdest=3)


def build_tx_b2b_alternate(vec):
    # Both codes resident before the first job, so each change is a code switch only
    checker_line(vec)
    for name in ALTERNATE_CODES:
        vec.code(name)
    for index in range(ALTERNATE_FRAMES):
        tx_job(vec, ALTERNATE_CODES[index % 2], TX_RING, tdest=index % 8)


def build_tx_b2b_rotate(vec):
    # Three codes in turn, so every job needs a table build behind the encoder's two banks
    checker_line(vec)
    for name in ROTATE_CODES:
        vec.code(name)
    for index in range(ROTATE_FRAMES):
        tx_job(vec, ROTATE_CODES[index % len(ROTATE_CODES)], TX_RING, tdest=index % 8)


def build_tx_abort_overlap(vec):
    # Group 0 is aborted in the middle, group 1 runs after the restart
    checker_line(vec)
    for _ in range(OVERLAP_FIRST):
        tx_job(vec, "uc1", TX_RING, tdest=2, allow_abort=True)
    for index in range(OVERLAP_SECOND):
        tx_job(vec, "uc1" if index == 0 else "z64_crc", TX_RING, tdest=2, group=1)


def build_arq_shared_reads(vec):
    # Group 0: combined use case 1 line frames on ring 0 and use case 1 memory frames on ring 1.
    # Group 1: the same line frames without combine and the same memory frames.
    code_id, code = vec.code("uc1")
    retries = []
    channels = []
    for index in range(max(SHARED_COMBINED, SHARED_MEMORY)):
        if index < SHARED_COMBINED:
            first_hard, first_erase, retry_hard, retry_erase = merge_pattern(vec, code,
                                                                             SHARED_MERGE_RATE)
            image = txn.column_words(*txn.derate(code, to_beats(first_hard),
                                                 to_beats(first_erase)))
            addr = vec.alloc(len(image))
            vec.preload(addr, image)
            combine_job(vec, "uc1", LINE_RING, retry_hard, retry_erase, addr, image,
                        max_iter=10)
            vec.admit(LINE_RING, top.KIND_LINE, True)
            retries.append((retry_hard, retry_erase))
        if index < SHARED_MEMORY:
            _, _, hard, erase, _ = mem_job_kept(vec, "uc1", MEM_RING, flip=0.002, max_iter=10)
            channels.append((hard, erase))
    for index in range(max(SHARED_COMBINED, SHARED_MEMORY)):
        if index < SHARED_COMBINED:
            vec.line_job("uc1", LINE_RING, max_iter=10, group=1, hard=retries[index][0],
                         erased=retries[index][1])
        if index < SHARED_MEMORY:
            mem_job_from_channel(vec, "uc1", MEM_RING, *channels[index], max_iter=10, group=1)


def mem_job_from_channel(vec, name, ring, chan_hard, chan_erase, max_iter, group):
    """RX_MEM job of a channel copy already drawn, as vec.mem_job builds it."""
    code_id, code = vec.code(name)
    image = txn.column_words(chan_hard, chan_erase)
    in_addr = vec.alloc(len(image))
    vec.preload(in_addr, image)
    received = int(chan_erase.reshape(-1)[transmitted_mask(code)].sum())
    desc, expect, out_addr, output, save_addr, save_image, _ = vec.decode_expect(
        name, ring, chan_hard, chan_erase, received, max_iter, True, False, False)
    desc |= in_addr << 128
    return vec.emit_job(ring, top.KIND_MEM, group, desc, expect,
                        top.FULL_256 & ~top.MASK_CORE & ~top.MASK_PHASE, True, code_id, False,
                        False, out_addr, output, save_addr, save_image)


def build_uc1_mem_throughput(vec):
    for _ in range(MEM_FRAMES):
        vec.mem_job("uc1", MEM_RING, flip=0.002, max_iter=10, et=False)


PERF_BUILDERS = {
    "tx_b2b": build_tx_b2b,
    "tx_b2b_alternate": build_tx_b2b_alternate,
    "tx_b2b_rotate": build_tx_b2b_rotate,
    "tx_abort_overlap": build_tx_abort_overlap,
    "arq_shared_reads": build_arq_shared_reads,
    "uc1_mem_throughput": build_uc1_mem_throughput,
}


def main():
    if len(sys.argv) != 4 or sys.argv[1] not in PERF_BUILDERS:
        print(__doc__)
        print("tests: " + " ".join(PERF_BUILDERS))
        return 2
    top.BUILDERS.update(PERF_BUILDERS)
    return top.main()


if __name__ == "__main__":
    sys.exit(main())
