#!/usr/bin/env python3
# Transmit code mix and code reload vector builders

"""gen_top_vectors.py adds TXCODES_BUILDERS to its own table.

tx_code_mix: eight codes, more than the encoder's four table banks, sent
back to back on TX rings 4 (TDEST 0 to 3) and 5 (TDEST 4 to 7). Group 0
cycles through every code twice in one order, so that no table survives
until its code comes back, then repeats four of them, so that their tables
are found again, then runs the whole order backwards. Group 1 is posted on
the idle encoder afterwards, and group 2, six jobs of six codes, while the
egress is held.

tx_code_reload: code R (every information column of degree 8) is
recommitted with new information shifts, shortening and puncturing while its
jobs are queued, and code I is invalidated with no job, then committed again
with new shifts. Later R is committed a third time while its jobs wait for a
table build. The aliased records come in the order R's second version, I's
second version, R's third version, and the test tells them apart by that
order. Group 0 warms every code, group 1 holds the jobs in flight across the
first commit (each with its frame under both versions), group 2 follows the
commit and holds one job on I that must end CODE_INVALID, and group 3
follows I's new commit. In group 4 four other codes with late payload reads
take every bank ahead of R's jobs across the second commit, and group 5
follows it.
"""

import dataclasses

import numpy as np

from crn_model.construct import build_code
from crn_model.encoder import egress_beats
from crn_model.transmit import galois_check, payload_image, variant_code
from gen_tx_vectors import (FULL_256, KIND_TX, MASK_CORE, MASK_PHASE, ST_OK, add_code,
                            checker_line, tx_job)

ST_CODE_INVALID = 5
LANES = 64
RING_DESTS = {4: (0, 1, 2, 3), 5: (4, 5, 6, 7)}
MIX_CODES = ["deg8", "z64_e512", "mb32_e640", "z64_crc", "z64_crc_b", "z24_adjacent",
             "z20_shift19", "z16_mb3"]
REPEATED = 4
STALL_READ_CYCLES = 6000


# Codes made here

def degree8_code(vec):
    """Z = 32 code whose 12 information columns all sit in every one of its 8 layers.

    The entries of each layer are shuffled, so that the column order the
    encoder builds differs from the order in the pool.
    """
    mb, kb = 8, 12
    code = build_code("deg8", 32, mb, kb, [list(range(mb))] * kb, r=3,
                      x=int(vec.rng.integers(0, 32)), rng=vec.rng, avoid_cycles=False, s=40,
                      p=48, crc=True,
                      weights=tuple(int(w) for w in vec.rng.integers(0, 4, 16)))
    for layer in code.layers:
        vec.rng.shuffle(layer)
    code.layers = [[(int(column), int(shift)) for column, shift in layer] for layer in code.layers]
    assert max(code.column_degrees()[:kb]) == 8 and min(code.column_degrees()[:kb]) == 8
    return checked(code)


def reload_version(vec, code):
    """New information shifts and weights, with other shortening and puncturing."""
    return checked(dataclasses.replace(variant_code(code, vec.rng), s=8, p=96))


def checked(code):
    rule = code.validate(lanes=LANES)
    assert rule == 0, f"{code.name}: validation rule {rule} broken"
    return code


def own_code(vec, key, code):
    if key not in vec.codes:
        add_code(vec, key, code)
    return vec.codes[key]


def dest(vec, ring):
    return RING_DESTS[ring][int(vec.rng.integers(0, len(RING_DESTS[ring])))]


def send(vec, name, ring, group, as_id=None):
    return tx_job(vec, name, ring, group=group, tdest=dest(vec, ring), as_id=as_id)[0]


# Code mix

def build_tx_code_mix(vec):
    checker_line(vec)
    own_code(vec, "deg8", degree8_code(vec))
    for name in MIX_CODES[1:]:
        if name == "z64_crc_b":
            # Same geometry as z64_crc under another id, so a wrong bank shows in the bits
            own_code(vec, name, checked(variant_code(vec.code("z64_crc")[1], vec.rng, name)))
        else:
            vec.code(name)
    order = [MIX_CODES[index] for index in vec.rng.permutation(len(MIX_CODES))]
    repeated = order[-REPEATED:]
    sequence = order + order + repeated + repeated + order[::-1]

    # Alternate the rings, which the encoder serves in rotation
    for index, name in enumerate(sequence):
        send(vec, name, 4 + index % 2, 0)
    for index, name in enumerate(order[-2:] + order[:1]):
        send(vec, name, 4 + index % 2, 1)

    # Group 2 waits behind a held egress, so that every bank is read by a job
    # in progress when the next code needs one
    for index, code in enumerate(vec.rng.permutation(len(MIX_CODES))[:6]):
        send(vec, MIX_CODES[code], 4 + index % 2, 2)
    print(f"gen_txcodes_vectors: code order {' '.join(sequence)}", flush=True)


# Code reload

def reload_pair(vec, code_id, versions, records, ring, group):
    """TX job of the reloaded code with its frame under the old and the new version.

    The payload buffer holds the longer payload, and a version with a shorter
    one reads its leading bits.
    """
    longest = max(versions, key=lambda code: code.payload_bits)
    payload = vec.rng.integers(0, 2, longest.payload_bits, dtype=np.uint8)
    image = payload_image(longest, payload, vec.rng)
    in_addr = vec.alloc(len(image))
    vec.preload(in_addr, image)
    tag = int(vec.rng.integers(0, 1 << 32))
    tdest = dest(vec, ring)
    desc = vec.descriptor(code_id, int(vec.rng.integers(0, 256)), bool(vec.rng.integers(0, 2)),
                          False, False, tag, 0, addr_in=in_addr) | tdest << 16
    expect = vec.cpl(ST_OK, 0, code_id, False, False, False, tag, ring, 0, 0, 0, 0)
    job = vec.emit_job(ring, KIND_TX, group, desc, expect, FULL_256 & ~MASK_CORE & ~MASK_PHASE,
                       True, code_id, False, False, 0, b"")
    for key, code, record in zip(("t", "talt"), versions, records):
        beats = egress_beats(code, payload[:code.payload_bits])
        consistent, crc_state = galois_check(code, beats)
        assert consistent and crc_state is not False, f"{code.name}: model codeword fails H or CRC"
        vec.lines.append(f"{key} {job} {tdest} {len(beats)} {record}")
        vec.lines.extend(f"b {beat:016x} 0" for beat in beats)
    return job


def invalid_job(vec, code_id, ring, group):
    """TX job on an invalidated code: CODE_INVALID, generation 0, nothing sent."""
    tag = int(vec.rng.integers(0, 1 << 32))
    desc = vec.descriptor(code_id, 10, True, False, False, tag, 0,
                          addr_in=vec.alloc(32)) | dest(vec, ring) << 16
    expect = vec.cpl(ST_CODE_INVALID, 0, code_id, False, False, False, tag, ring, 0, 0, 0, 0)
    return vec.emit_job(ring, KIND_TX, group, desc, expect, FULL_256 & ~MASK_CORE & ~MASK_PHASE,
                        False, code_id, False, False, 0, b"")


def job_in_addr(vec, job):
    start = vec.lines.index(next(line for line in vec.lines if line.startswith(f"job {job} ")))
    return int(vec.lines[start + 1].split()[1], 16) >> 128 & ((1 << 48) - 1)


def build_tx_code_reload(vec):
    checker_line(vec)
    old = degree8_code(vec)
    reload_id, _ = own_code(vec, "deg8", old)
    others = ["z64_crc", "mb32_e640", "z24_adjacent", "z16_mb3"]
    for name in others:
        vec.code(name)
    invalid_id, invalid_old = vec.code("z20_shift19")
    second_record, second = own_code(vec, "deg8_v2", reload_version(vec, old))
    again_record, _ = own_code(vec, "z20_shift19_v2",
                               checked(variant_code(invalid_old, vec.rng, "z20_shift19_v2")))
    third_record, third = own_code(vec, "deg8_v3",
                                   checked(variant_code(old, vec.rng, "deg8_v3")))
    for record, target in ((second_record, reload_id), (again_record, invalid_id),
                           (third_record, reload_id)):
        vec.lines.append(f"alias {record} {target}")

    # Group 0: every code, so that six codes have competed for the four banks
    for index, name in enumerate(["deg8", "z20_shift19"] + others + ["deg8", "z20_shift19"]):
        send(vec, name, 4 + index % 2, 0)

    # Group 1: the reloaded code first on both rings, then the others between
    for index in range(12):
        ring = 4 + index % 2
        if index >= 6 and index % 3 == 0:
            send(vec, others[0], ring, 1)
        reload_pair(vec, reload_id, (old, second), (reload_id, second_record), ring, 1)

    # Group 2: after the commit, with one job on the invalidated code
    for index in range(6):
        ring = 4 + index % 2
        send(vec, "deg8_v2", ring, 2, as_id=reload_id)
        if index == 2:
            invalid_job(vec, invalid_id, ring, 2)
        if index % 2:
            send(vec, others[index % len(others)], ring, 2)

    # Group 3: after the invalidated code is committed again
    for index in range(6):
        ring = 4 + index % 2
        send(vec, "z20_shift19_v2" if index % 2 == 0 else "deg8_v2", ring, 3,
             as_id=invalid_id if index % 2 == 0 else reload_id)
        if index == 3:
            send(vec, others[0], ring, 3)

    # Group 4: four other codes whose payload reads are answered late hold
    # every bank, so that the reloaded code's jobs wait for a table build
    for index, name in enumerate(others):
        job = send(vec, name, 4 + index % 2, 4)
        addr = job_in_addr(vec, job)
        size = max(32, -(-vec.code(name)[1].payload_bits // 256) * 32)
        vec.lines.append(f"rdelay {addr:012x} {addr + size - 1:012x} {STALL_READ_CYCLES}")
    for index in range(8):
        reload_pair(vec, reload_id, (second, third), (second_record, third_record), 4 + index % 2,
                    4)

    # Group 5: after the second commit
    for index in range(4):
        send(vec, "deg8_v3", 4 + index % 2, 5, as_id=reload_id)
    send(vec, others[1], 4, 5)


TXCODES_BUILDERS = {
    "tx_code_mix": build_tx_code_mix,
    "tx_code_reload": build_tx_code_reload,
}
