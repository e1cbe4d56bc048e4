#!/usr/bin/env python3
# Unload fault, descriptor wait and mixed traffic vector builders

"""gen_top_vectors.py adds UNLOAD_BUILDERS to its own table."""

import gen_top_vectors as top
from gen_tx_vectors import checker_line, combine_job, merge_pattern, tx_job
from crn_model import txn
from crn_model.encoder import to_beats

DESC_WAIT_LATENCIES = (20, 100, 200)
DESC_WAIT_FRAMES = 6
DESC_WAIT_TRIALS = 3
DESC_WAIT_MEM_JOBS = 3
DESC_WAIT_WIDE = "mb32_e640"
SHORT_FRAME_BEATS = 2


def short_combined_job(vec, name, ring, group):
    """Combined line frame cut to two beats, so its first copy is read and discarded."""
    code_id, code = vec.code(name)
    hard, erased = vec.channel(code, 0.01, 0.0)
    image = txn.column_words(*txn.derate(code, to_beats(hard), to_beats(erased)))
    first_addr = vec.alloc(len(image))
    vec.preload(first_addr, image)
    tag = int(vec.rng.integers(0, 1 << 32))
    out_addr = vec.alloc(32)
    desc = vec.descriptor(code_id, 8, True, False, False, tag, out_addr, addr_in=first_addr,
                          combine=True)
    expect = vec.cpl(top.ST_LENGTH_ERROR, 0, code_id, False, False, False, tag, ring, 0, 0, 0, 0)
    mask = top.FULL_256 & ~(top.MASK_CORE | top.MASK_GENERATION | top.MASK_ERASURES
                            | top.MASK_PHASE)
    job = vec.emit_job(ring, top.KIND_LINE, group, desc, expect, mask, False, code_id, False,
                       False, out_addr, b"")
    vec.admit(ring, top.KIND_LINE, True)
    vec.emit_frame(ring, group, job, to_beats(hard)[:SHORT_FRAME_BEATS],
                   [0] * SHORT_FRAME_BEATS, False)
    return job


def build_desc_wait(vec):
    """Short line frames, one group per memory read latency of the sweep.

    Groups 3 to 5 hold the worst case of each latency: memory frames on ring 1
    and two-beat combined frames on ring 2, whose first copies (n_b = 128, 256
    beats) fill the read channel, and one line frame on ring 0 per trial.
    """
    for group in range(len(DESC_WAIT_LATENCIES)):
        for _ in range(DESC_WAIT_FRAMES):
            vec.line_job("z16_mb3", 0, flip=0.01, max_iter=6, group=group)
    for step in range(len(DESC_WAIT_LATENCIES)):
        group = len(DESC_WAIT_LATENCIES) + step
        for _ in range(DESC_WAIT_TRIALS):
            for _ in range(DESC_WAIT_MEM_JOBS):
                vec.mem_job(DESC_WAIT_WIDE, 1, flip=0.005, max_iter=6, group=group)
            short_combined_job(vec, DESC_WAIT_WIDE, 2, group)
            vec.line_job("z16_mb3", 0, flip=0.01, max_iter=6, group=group)


def build_unload_fault(vec):
    """A clean frame, a use case 1 memory frame that decodes, then a clean frame after them.

    The first frame gives the use case 1 job a nonzero descriptor index. The
    use case 1 job is followed by its model counts for each channel store
    slice of its last column that the unload can find corrupted.
    """
    vec.mem_job("z16_mb3", 1, flip=0.01, group=0)
    job, code, hard, erase, completion = mem_job_kept(vec, "uc1", 1, flip=0.002, max_iter=10,
                                                      et=False, group=0)
    unload_slices_line(vec, job, code, hard, erase, completion, code.nb - 1)
    vec.mem_job("z16_mb3", 1, flip=0.01, group=1)


def mem_job_kept(vec, name, ring, **options):
    """vec.mem_job that also returns the channel copy and the model's decode."""
    kept = {}
    original = vec.decode_expect

    def keep(name, ring, hard, erase, *rest):
        result = original(name, ring, hard, erase, *rest)
        kept.update(hard=hard, erase=erase, completion=result[-1])
        return result

    vec.decode_expect = keep
    try:
        job = vec.mem_job(name, ring, **options)
    finally:
        vec.decode_expect = original
    return job, vec.codes[name][1], kept["hard"], kept["erase"], kept["completion"]


def unload_slices_line(vec, job, code, hard, erase, completion, column):
    """Record "uslice JOB COLUMN COUNT" then corrected and erased counts per slice.

    Interface specification, Faults and recovery: a channel store parity error found by
    the unload erases the lanes of its slice for the counts of the entry.
    """
    pairs = [txn.unload_slice_counts(code, completion, hard, erase, column,
                                     txn.slice_lanes(code, index))
             for index in range(-(-code.z // txn.SLICE_LANES))]
    vec.lines.append(f"uslice {job} {column} {len(pairs)} "
                     + " ".join(f"{corrected} {erased}" for corrected, erased in pairs))


def build_save_fault(vec):
    """A clean frame, a failing use case 1 memory frame with save, then a clean frame."""
    vec.mem_job("z16_mb3", 1, flip=0.01, group=0)
    vec.code("uc1")
    for _ in range(20):
        mark = len(vec.lines), vec.jobs, vec.next_addr
        vec.mem_job("uc1", 1, flip=0.06, max_iter=2, et=False, save=True, group=0)
        expect = next(line for line in vec.lines[::-1] if line.startswith("x "))
        if int(expect.split()[1][-2:], 16) != 0:
            break
        del vec.lines[mark[0]:]
        vec.jobs, vec.next_addr = mark[1], mark[2]
    else:
        raise RuntimeError("save_fault: no failing use case 1 frame in 20 draws")
    vec.mem_job("z16_mb3", 1, flip=0.01, group=1)


def build_random_traffic(vec):
    """Line, memory, combined and TX jobs on seven rings in random order."""
    checker_line(vec)
    names = ["z16_mb3", "z20_shift19", "z24_adjacent", "z32_short_crc", "z64_crc", "mb32_e640"]
    for name in names:
        vec.code(name)
    for _ in range(64):
        choice = int(vec.rng.integers(0, 8))
        name = names[int(vec.rng.integers(0, len(names)))]
        if choice < 3:
            ring = int(vec.rng.integers(0, 3))
            vec.line_job(name, ring, flip=float(vec.rng.choice([0.0, 0.005, 0.02, 0.05])),
                         erase=float(vec.rng.choice([0.0, 0.02, 0.1])),
                         et=bool(vec.rng.integers(0, 2)), whole=bool(vec.rng.integers(0, 2)),
                         save=bool(vec.rng.integers(0, 4) == 0),
                         max_iter=int(vec.rng.integers(1, 25)))
        elif choice < 5:
            vec.mem_job(name, 4, flip=float(vec.rng.choice([0.0, 0.01, 0.03])),
                        erase=float(vec.rng.choice([0.0, 0.05])),
                        whole=bool(vec.rng.integers(0, 2)),
                        save=bool(vec.rng.integers(0, 3) == 0),
                        max_iter=int(vec.rng.integers(1, 25)))
        elif choice < 6:
            _, code = vec.code(name)
            first_hard, first_erase, retry_hard, retry_erase = merge_pattern(vec, code, 0.05)
            image = txn.column_words(*txn.derate(code, to_beats(first_hard),
                                                 to_beats(first_erase)))
            addr = vec.alloc(len(image))
            vec.preload(addr, image)
            combine_job(vec, name, 3, retry_hard, retry_erase, addr, image,
                        save=bool(vec.rng.integers(0, 2)))
            vec.admit(3, 0, True)
        else:
            ring = 5 + int(vec.rng.integers(0, 2))
            tx_job(vec, name, ring, tdest=(ring - 5) * 4 + int(vec.rng.integers(0, 4)))


UNLOAD_BUILDERS = {
    "desc_wait": build_desc_wait,
    "unload_fault": build_unload_fault,
    "save_fault": build_save_fault,
    "random_traffic": build_random_traffic,
}
