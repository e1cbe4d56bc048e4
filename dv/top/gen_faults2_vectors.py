#!/usr/bin/env python3
# Uncorrectable error, fault status, reset and bus load vectors

"""Vector builders of the uncorrectable error, per-type fault status, reset
and bursts-in-flight tests.

gen_top_vectors.py adds FAULTS2_BUILDERS to its own table. Run alone from the
repository root for a quick look at one file:
    python3 dv/top/gen_faults2_vectors.py TEST SEED OUTFILE
"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_top_vectors as top  # noqa: E402
from crn_model import txn  # noqa: E402
from crn_model.encoder import to_beats  # noqa: E402
from gen_tx_vectors import checker_line, merge_pattern, tx_job  # noqa: E402

LINE_RING = 0
MEM_RING = 1
TX_RING = 4
ST_CODE_ECC_ERROR = 6
MASK_PHASE = 1 << 31
MASK_CORE = 3 << 83
FULL_256 = (1 << 256) - 1

# The code whose pool word the ECC tests corrupt is committed first, as id 0
ECC_CODE = "z16_mb3"
CLEAN_CODE = "z64_crc"


def first_copy_image(vec, code, rate=0.05):
    """First copy and retransmission channels, the first copy preloaded."""
    first_hard, first_erase, retry_hard, retry_erase = merge_pattern(vec, code, rate)
    image = txn.column_words(*txn.derate(code, to_beats(first_hard), to_beats(first_erase)))
    addr = vec.alloc(len(image))
    vec.preload(addr, image)
    return addr, image, retry_hard, retry_erase


def arq_job(vec, name, ring, group=0, max_iter=20, et=True, flip_first=0.05, status=None):
    """Line frame combined with a preloaded first copy; status overrides the model outcome."""
    code_id, code = vec.code(name)
    addr, image, retry_hard, retry_erase = first_copy_image(vec, code, flip_first)
    data, user = to_beats(retry_hard), to_beats(retry_erase)
    first = txn.from_column_words(image, code.nb, code.z)
    result = txn.expected_line_decode(code, data, user, max_iter, et, False, first_copy=first)
    tag = int(vec.rng.integers(0, 1 << 32))
    out_addr = vec.alloc(len(result.output))
    desc = vec.descriptor(code_id, max_iter, et, False, False, tag, out_addr, addr_in=addr,
                          combine=True)
    mask = FULL_256 & ~MASK_CORE & ~MASK_PHASE
    if status is None:
        expect = vec.cpl(txn.STATUS_CODES[result.status], result.iterations, code_id,
                         result.converged, code.crc, bool(result.crc_ok), tag, ring,
                         result.unsatisfied, result.corrected, result.erased, len(result.output))
        job = vec.emit_job(ring, top.KIND_LINE, group, desc, expect, mask, True, code_id, False,
                           False, out_addr, result.output)
    else:
        # Not decoded: every field but status, code id, tag, index and ring is 0
        expect = vec.cpl(status, 0, code_id, False, False, False, tag, ring, 0, 0, 0, 0)
        job = vec.emit_job(ring, top.KIND_LINE, group, desc, expect, FULL_256 & ~MASK_PHASE,
                           False, code_id, False, False, out_addr, b"")
    vec.admit(ring, top.KIND_LINE, True)
    vec.emit_frame(ring, group, job, data, user, False)
    return job


def undecoded_line_job(vec, name, ring, status, group=0):
    """Line job that completes without a decode; its frame is still taken."""
    code_id, code = vec.code(name)
    hard, erased = vec.channel(code, 0.01, 0.0)
    tag = int(vec.rng.integers(0, 1 << 32))
    out_addr = vec.alloc(32)
    desc = vec.descriptor(code_id, 20, True, False, False, tag, out_addr)
    expect = vec.cpl(status, 0, code_id, False, False, False, tag, ring, 0, 0, 0, 0)
    job = vec.emit_job(ring, top.KIND_LINE, group, desc, expect, FULL_256 & ~MASK_PHASE, False,
                       code_id, False, False, out_addr, b"")
    vec.admit(ring, top.KIND_LINE, True)
    vec.emit_frame(ring, group, job, to_beats(hard), to_beats(erased), False)
    return job


def undecoded_mem_job(vec, name, ring, status, group=0):
    """Memory job that completes without a decode."""
    code_id, code = vec.code(name)
    hard, erased = vec.channel(code, 0.01, 0.0)
    image = txn.column_words(*txn.derate(code, to_beats(hard), to_beats(erased)))
    in_addr = vec.alloc(len(image))
    vec.preload(in_addr, image)
    tag = int(vec.rng.integers(0, 1 << 32))
    out_addr = vec.alloc(32)
    desc = vec.descriptor(code_id, 20, True, False, False, tag, out_addr, addr_in=in_addr)
    expect = vec.cpl(status, 0, code_id, False, False, False, tag, ring, 0, 0, 0, 0)
    if vec.admission.rings[ring].state != 1:
        vec.admission.configure(ring, top.KIND_MEM)
    return vec.emit_job(ring, top.KIND_MEM, group, desc, expect, FULL_256 & ~MASK_PHASE, False,
                        code_id, False, False, out_addr, b"")


def tx_code_ecc_job(vec, name, ring, tdest):
    """TX job that reads a corrupted code: it reports the generation it took and sends nothing."""
    job, _, _ = tx_job(vec, name, ring, tdest=tdest, status=ST_CODE_ECC_ERROR)
    start = vec.lines.index(next(line for line in vec.lines if line.startswith(f"job {job} ")))
    fields = vec.lines[start].split()
    fields[5] = "1"
    vec.lines[start] = " ".join(fields)
    return job


def build_code_ecc_jobs(vec):
    # Group 0 reads the corrupted code on every job type, group 1 runs on a
    # clean code beside it, group 2 on the corrupted code once it is written again
    checker_line(vec)
    vec.code(ECC_CODE)
    vec.code(CLEAN_CODE)
    undecoded_line_job(vec, ECC_CODE, LINE_RING, ST_CODE_ECC_ERROR)
    arq_job(vec, ECC_CODE, LINE_RING, status=ST_CODE_ECC_ERROR)
    undecoded_mem_job(vec, ECC_CODE, MEM_RING, ST_CODE_ECC_ERROR)
    tx_code_ecc_job(vec, ECC_CODE, TX_RING, 1)
    for group in (1, 2):
        name = CLEAN_CODE if group == 1 else ECC_CODE
        vec.line_job(name, LINE_RING, flip=0.01, group=group)
        arq_job(vec, name, LINE_RING, group=group)
        vec.mem_job(name, MEM_RING, flip=0.01, group=group)
        tx_job(vec, name, TX_RING, tdest=1, group=group)


def build_rob_ecc_jobs(vec):
    # Ring 0: two line jobs fill the completion queue, then a line job and a
    # combined job whose records take double flips, then a line job whose
    # record takes a single flip. Ring 1: two fill, one double flip, one clean.
    vec.code(ECC_CODE)
    for index in range(5):
        if index == 3:
            arq_job(vec, ECC_CODE, LINE_RING)
        else:
            vec.line_job(ECC_CODE, LINE_RING, flip=0.01)
    for index in range(4):
        vec.mem_job(ECC_CODE, MEM_RING, flip=0.01)


DMA_FLIP_JOBS = 96


def build_dma_buffer_flips(vec):
    # Memory frames whose reads and output writes pass the DMA buffers while
    # the test flips their words
    vec.code(CLEAN_CODE)
    for index in range(DMA_FLIP_JOBS):
        vec.mem_job(CLEAN_CODE, MEM_RING, flip=0.01, max_iter=20, whole=index % 2 == 0)


def long_arq_job(vec, ring, group=0):
    arq_job(vec, CLEAN_CODE, ring, group=group, max_iter=120, et=False, flip_first=0.02)


def long_mem_job(vec, ring, group=0):
    vec.mem_job(CLEAN_CODE, ring, flip=0.01, max_iter=120, et=False, whole=True, group=group)


def build_fault_status_types(vec):
    # Group 0: one long combined job for a fault and a repeat fault. Group 1:
    # a combined job and a memory job loaded in the last core in service.
    # Group 2: short jobs once the cores are back.
    vec.code("z16_mb3")
    long_arq_job(vec, LINE_RING, group=0)
    long_arq_job(vec, LINE_RING, group=1)
    long_mem_job(vec, MEM_RING, group=1)
    for _ in range(2):
        vec.line_job("z16_mb3", LINE_RING, flip=0.01, group=2)
        arq_job(vec, "z16_mb3", LINE_RING, group=2)
        vec.mem_job("z16_mb3", MEM_RING, flip=0.01, group=2)


RESET_TX_POINTS = 3


def build_reset_tx_points(vec):
    # One group per reset point (idle, unload, egress), then a last group that
    # runs to completion. Whole-codeword decodes keep the unload long, and TX
    # frames of the use case 1 code keep the egress busy.
    checker_line(vec)
    vec.code(CLEAN_CODE)
    vec.code("uc1")
    for group in range(RESET_TX_POINTS + 1):
        for index in range(4):
            vec.line_job(CLEAN_CODE, LINE_RING, flip=0.02, max_iter=30, whole=True, group=group)
            vec.mem_job(CLEAN_CODE, MEM_RING, flip=0.02, max_iter=30, whole=index % 2 == 0,
                        group=group)
            tx_job(vec, "uc1" if index % 2 == 0 else CLEAN_CODE, TX_RING, tdest=2, group=group)


BURST_COMBINED = 4
BURST_MEMORY = 9
BURST_TX = 8
BURST_MEM_RINGS = (1, 2, 3)
BURST_TX_RINGS = (4, 5, 6, 7)


def build_bursts_in_flight(vec):
    # Combined use case 1 frames, whose first copies fill the combiner's 256
    # beats, beside use case 1 memory frames of three rings, payload reads of
    # four TX rings and descriptor reads of all eight rings
    checker_line(vec)
    vec.code("uc1")
    for index in range(max(BURST_COMBINED, BURST_MEMORY, BURST_TX)):
        if index < BURST_COMBINED:
            arq_job(vec, "uc1", LINE_RING, max_iter=10, flip_first=0.01)
        if index < BURST_MEMORY:
            ring = BURST_MEM_RINGS[index % len(BURST_MEM_RINGS)]
            vec.mem_job("uc1", ring, flip=0.002, max_iter=10, whole=True)
        if index < BURST_TX:
            ring = BURST_TX_RINGS[index % len(BURST_TX_RINGS)]
            tx_job(vec, "uc1", ring, tdest=ring - 1)


def build_kb5_code(vec):
    # The code with the fewest information columns that the rules allow, on every job type
    checker_line(vec)
    vec.code("z16_kb5")
    for index in range(3):
        vec.line_job("z16_kb5", LINE_RING, flip=0.01 * index, max_iter=20, whole=index == 1)
        vec.mem_job("z16_kb5", MEM_RING, flip=0.01 * index, max_iter=20, whole=index == 2)
        arq_job(vec, "z16_kb5", LINE_RING, flip_first=0.03)
        tx_job(vec, "z16_kb5", TX_RING, tdest=index)


FAULTS2_BUILDERS = {
    "code_ecc_jobs": build_code_ecc_jobs,
    "rob_ecc_jobs": build_rob_ecc_jobs,
    "dma_buffer_flips": build_dma_buffer_flips,
    "fault_status_types": build_fault_status_types,
    "reset_tx_points": build_reset_tx_points,
    "bursts_in_flight": build_bursts_in_flight,
    "kb5_code": build_kb5_code,
}


def main():
    if len(sys.argv) != 4 or sys.argv[1] not in FAULTS2_BUILDERS:
        print(__doc__)
        print("tests: " + " ".join(FAULTS2_BUILDERS))
        return 2
    top.BUILDERS.update(FAULTS2_BUILDERS)
    return top.main()


if __name__ == "__main__":
    sys.exit(main())
