#!/usr/bin/env python3
# Receive robustness and fault recovery vectors

"""Vector builders of the receive robustness and fault recovery tests.

gen_top_vectors.py adds RX_BUILDERS to its own table. Run alone from the
repository root for a quick look at one file:
    python3 dv/top/gen_rx_vectors.py TEST SEED OUTFILE
"""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_top_vectors as top  # noqa: E402
from crn_model.encoder import transmitted_mask  # noqa: E402

PAUSE_CODES = ["z16_mb3", "z20_shift19", "z24_adjacent", "z32_limits", "z32_short_crc",
               "z32_punct_max", "z64_crc", "mb32_e640", "uc1"]
PAUSE_MAX = 400


def beat_kinds(code):
    """Class of every beat start: 'edge' on a column boundary, 'split' when a
    column boundary falls inside the beat, 'inside' when the beat lies in one column."""
    positions = np.flatnonzero(transmitted_mask(code))
    columns = positions // code.z
    kinds = []
    for beat in range(-(-code.e // 64)):
        first = beat * 64
        last = min(first + 63, code.e - 1)
        if beat > 0 and columns[first - 1] != columns[first]:
            kinds.append("edge")
        elif columns[first] != columns[last]:
            kinds.append("split")
        else:
            kinds.append("inside")
    return kinds


def add_pauses(vec, code, count):
    """Pause before a few beats of the frame just emitted, one of each kind the code has."""
    kinds = beat_kinds(code)
    chosen = {}
    for kind in ("edge", "split", "inside"):
        beats = [index for index, value in enumerate(kinds) if value == kind and index > 0]
        if beats:
            chosen[int(vec.rng.choice(beats))] = kind
    while len(chosen) < min(count, len(kinds)):
        chosen.setdefault(int(vec.rng.integers(0, len(kinds))), "random")
    for beat in sorted(chosen):
        vec.lines.append(f"p {beat} {int(vec.rng.integers(1, PAUSE_MAX + 1))}")
    return chosen


def build_line_pauses(vec):
    # Two frames per code across two rings, the first frame of a code paused at its first beat too
    seen = set()
    for index in range(2):
        for name in PAUSE_CODES:
            if name == "uc1" and index > 0:
                continue
            _, code = vec.code(name)
            ring = (index + len(seen)) % 2
            vec.line_job(name, ring, flip=0.01 * index, erase=0.02, max_iter=12,
                         whole=index == 1)
            chosen = add_pauses(vec, code, 5)
            seen.update(chosen.values())
            if index == 0:
                vec.lines.append(f"p 0 {int(vec.rng.integers(1, PAUSE_MAX + 1))}")
    assert {"edge", "split", "inside"} <= seen, f"pause kinds covered: {sorted(seen)}"


RESET_POINTS = 5


def build_reset_points(vec):
    # One group per reset point, long whole-codeword decodes so that decode and
    # unload last, then a last group that runs to completion
    vec.code("z24_adjacent")
    vec.code("z64_crc")
    for group in range(RESET_POINTS + 1):
        for index in range(6 if group < RESET_POINTS else 8):
            vec.line_job("z64_crc", index % 2, flip=0.02, max_iter=40, et=index % 3 == 0,
                         whole=True, save=index % 4 == 1, group=group)
            if index % 2 == 0:
                vec.mem_job("z24_adjacent", 2, flip=0.02, max_iter=20, whole=index == 2,
                            group=group)


def status_of_last(vec):
    line = next(text for text in reversed(vec.lines) if text.startswith("x "))
    return int(line.split()[1][-2:], 16)


def job_until(vec, make, wanted, what):
    """Draw the channel again until the model gives the wanted status."""
    for _ in range(20):
        mark, frames, jobs = len(vec.lines), vec.frames, vec.jobs
        make()
        if status_of_last(vec) == wanted:
            return
        del vec.lines[mark:]
        vec.frames, vec.jobs = frames, jobs
    raise AssertionError(f"{what}: no channel gives status {wanted}")


def build_abort_unload(vec):
    # Group 0: line jobs aborted in an unload. Group 1: failing RX_MEM jobs
    # aborted while their channel copy is saved. Group 2: traffic after restart.
    vec.code("z64_crc")
    for _ in range(6):
        vec.line_job("z64_crc", 0, flip=0.02, max_iter=20, whole=True, allow_abort=True,
                     group=0)
    for index in range(6):
        job_until(vec, lambda: vec.mem_job("z64_crc", 1, flip=0.12, max_iter=8, save=True,
                                           allow_abort=True, group=1),
                  top.ST_DECODE_FAIL, f"saved job {index}")
    for index in range(4):
        vec.line_job("z64_crc", 0, flip=0.02, max_iter=20, whole=index % 2 == 0, group=2)
        vec.mem_job("z64_crc", 1, flip=0.12 if index % 2 else 0.01, max_iter=8, save=True,
                    group=2)


UC3_JOBS = 360
UC3_CODES = ["z16_mb3", "z24_adjacent", "z32_short_crc", "z64_crc", "mb32_e640"]


def build_uc3_flips(vec):
    # Back-to-back line and memory stream, one use case 1 frame in ten
    vec.code("uc1")
    for name in UC3_CODES:
        vec.code(name)
    for index in range(UC3_JOBS):
        if index % 2 == 0:
            name = "uc1" if index % 20 == 0 else UC3_CODES[(index // 2) % len(UC3_CODES)]
            vec.line_job(name, 0, flip=0.01, max_iter=10 if name == "uc1" else 20, et=False,
                         whole=index % 4 == 0, save=index % 8 == 2)
        else:
            name = UC3_CODES[(index // 2 + 2) % len(UC3_CODES)]
            vec.mem_job(name, 1, flip=0.01, max_iter=20, et=False, whole=index % 3 == 0)


def long_job(vec, ring, group=0, iterations=120, allow_abort=False):
    vec.line_job("z64_crc", ring, flip=0.01, max_iter=iterations, et=False, whole=True,
                 group=group, allow_abort=allow_abort)


def short_jobs(vec, group, count):
    for _ in range(count):
        vec.line_job("z16_mb3", 0, max_iter=10, et=True, group=group)


def build_repeat_fault(vec):
    long_job(vec, 0)
    short_jobs(vec, 1, 4)


def build_watchdog_expiry(vec):
    for index in range(6):
        if index % 3 == 0:
            long_job(vec, 0, iterations=60)
        else:
            vec.line_job("z16_mb3", 0, max_iter=10, et=True)


def build_dr3_no_core(vec):
    for _ in range(3):
        long_job(vec, 0)
    short_jobs(vec, 1, 4)


def build_dr2_oldest_fault(vec):
    for _ in range(10):
        long_job(vec, 0)


def build_core_remove(vec):
    for _ in range(10):
        long_job(vec, 0, iterations=60)
    short_jobs(vec, 1, 4)


def build_abort_redecode(vec):
    for _ in range(6):
        long_job(vec, 0, allow_abort=True)
    short_jobs(vec, 1, 4)


def build_fault_log_multi(vec):
    for _ in range(12):
        long_job(vec, 0, iterations=60)


def build_all_buffers_faulted(vec):
    for _ in range(2 * 4):
        long_job(vec, 0)
    short_jobs(vec, 1, 4)


def build_redecode_line_rate(vec):
    for _ in range(20):
        vec.line_job("uc1", 0, flip=0.002, max_iter=10, et=False)


RX_BUILDERS = {
    "uc3_flips": build_uc3_flips,
    "repeat_fault": build_repeat_fault,
    "watchdog_expiry": build_watchdog_expiry,
    "dr3_no_core": build_dr3_no_core,
    "dr2_oldest_fault": build_dr2_oldest_fault,
    "core_remove": build_core_remove,
    "abort_redecode": build_abort_redecode,
    "fault_log_multi": build_fault_log_multi,
    "all_buffers_faulted": build_all_buffers_faulted,
    "redecode_line_rate": build_redecode_line_rate,
    "abort_unload": build_abort_unload,
    "line_pauses": build_line_pauses,
    "reset_points": build_reset_points,
}


def main():
    if len(sys.argv) != 4 or sys.argv[1] not in RX_BUILDERS:
        print(__doc__)
        print("tests: " + " ".join(RX_BUILDERS))
        return 2
    top.BUILDERS.update(RX_BUILDERS)
    return top.main()


if __name__ == "__main__":
    sys.exit(main())
