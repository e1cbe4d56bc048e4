#!/usr/bin/env python3
# Transmit, ARQ and statistics vector builders

"""gen_top_vectors.py adds TX_BUILDERS to its own table."""

import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from crn_model import encode, txn  # noqa: E402
from crn_model.encoder import egress_beats, rate_match, to_beats, transmitted_mask  # noqa: E402
from crn_model.transmit import (galois_check, merge_combinations, payload_image,  # noqa: E402
                                variant_code)

KIND_LINE = 0
KIND_MEM = 1
KIND_TX = 2
ST_OK = 0
ST_DECODE_FAIL = 1
ST_DMA_READ_ERROR = 7
ST_UNSUPPORTED = 12
RESP_SLVERR = 2
RESP_DECERR = 3
FULL_256 = (1 << 256) - 1
MASK_CORE = ((1 << 2) - 1) << 83
MASK_PHASE = 1 << 31
MASK_GENERATION = ((1 << 8) - 1) << 20
CHECKER = os.path.join(ROOT, "dv", "top", "check_tx_frames.py")

TEAM_CODES = ["z16_mb3", "z20_shift19", "z24_adjacent", "z32_short_crc", "z32_short_all",
              "z32_limits", "z32_punct_max", "z64_crc", "mb32_e640", "uc1"]
ARQ_CODES = ["z20_shift19", "z32_limits", "z64_crc", "mb32_e640"]


# Transmit jobs

def tx_job(vec, name, ring, group=0, tdest=None, allow_abort=False, payload=None,
           status=ST_OK, in_addr=None, as_id=None):
    """TX job with its payload buffer and expected egress beats.

    as_id sends the job under the id that the named code is committed as.
    """
    code_id, code = vec.code(name)
    if as_id is not None:
        code_id = as_id
    if payload is None:
        payload = vec.rng.integers(0, 2, code.payload_bits, dtype=np.uint8)
    if tdest is None:
        tdest = int(vec.rng.integers(0, 8))
    image = payload_image(code, payload, vec.rng)
    if in_addr is None:
        in_addr = vec.alloc(len(image))
        vec.preload(in_addr, image)
    beats = egress_beats(code, payload)
    assert len(beats) == -(-code.e // 64)

    # Every expected frame is itself checked against H before it is used
    consistent, crc_state = galois_check(code, beats)
    assert consistent and crc_state is not False, f"{name}: model codeword fails H or CRC"

    tag = int(vec.rng.integers(0, 1 << 32))
    max_iter = int(vec.rng.integers(0, 256))
    desc = vec.descriptor(code_id, max_iter, bool(vec.rng.integers(0, 2)), False, False, tag, 0,
                          addr_in=in_addr) | tdest << 16
    # A TX completion reports the generation of the code it took, also on a read error
    use_gen = status in (ST_OK, ST_DMA_READ_ERROR)
    expect = vec.cpl(status, 0, code_id, False, False, False, tag, ring, 0, 0, 0, 0)
    mask = FULL_256 & ~MASK_CORE & ~MASK_PHASE
    job = vec.emit_job(ring, KIND_TX, group, desc, expect, mask, use_gen, code_id, False,
                       allow_abort, 0, b"")
    vec.lines.append(f"t {job} {tdest} {len(beats)} {vec.codes[name][0]}")
    vec.lines.extend(f"b {beat:016x} 0" for beat in beats)
    return job, payload, beats


def tx_error_range(vec, addr, nbytes, resp, delay=0):
    """Read error range over a payload part, optionally answered late."""
    vec.lines.append(f"r {addr:012x} {addr + nbytes - 1:012x} {resp} 0")
    if delay:
        vec.lines.append(f"rdelay {addr:012x} {addr + nbytes - 1:012x} {delay}")


def checker_line(vec):
    vec.lines.append(f"txcheck {CHECKER}")


def build_tx_codes(vec):
    checker_line(vec)
    for name in TEAM_CODES:
        for _ in range(1 if name == "uc1" else 3):
            tx_job(vec, name, 4)


def build_tx_uc1_cycles(vec):
    checker_line(vec)
    for _ in range(3):
        tx_job(vec, "uc1", 4, tdest=5)


def loopback_pair(vec, name, tx_ring, rx_ring, flip, erase, group=0):
    """TX job whose egress frame returns on the line with channel errors."""
    code_id, code = vec.code(name)
    for _ in range(50):
        payload = vec.rng.integers(0, 2, code.payload_bits, dtype=np.uint8)
        sent = rate_match(code, encode(code, payload))
        flips = (vec.rng.random(code.e) < flip).astype(np.uint8)
        erased = (vec.rng.random(code.e) < erase).astype(np.uint8)
        hard = sent ^ flips
        data, user = to_beats(hard), to_beats(erased)
        chan_hard, chan_erase = txn.derate(code, data, user)
        result = txn.expected_decode(code, chan_hard, chan_erase, 20, True)
        info = np.unpackbits(np.frombuffer(result.output, dtype=np.uint8),
                             bitorder="little")[:code.payload_bits]
        if result.status == "OK" and np.array_equal(info, payload):
            break
    else:
        raise RuntimeError(f"{name}: no loopback channel decodes in 50 draws")
    tx, _, beats = tx_job(vec, name, tx_ring, group=group, tdest=rx_ring, payload=payload)
    received = int(erased.sum())
    desc, expect, out_addr, output, save_addr, save_image, _ = vec.decode_expect(
        name, rx_ring, chan_hard, chan_erase, received, 20, True, False, False)
    rx = vec.emit_job(rx_ring, KIND_LINE, group, desc, expect, FULL_256 & ~MASK_CORE & ~MASK_PHASE,
                      True, code_id, False, False, out_addr, output, save_addr, save_image)
    flip_beats = to_beats(flips)
    vec.lines.append(f"l {tx} {rx} {rx_ring} {len(beats)}")
    vec.lines.extend(f"b {mask:016x} {user_word:016x}" for mask, user_word in zip(flip_beats, user))


def build_tx_loopback(vec):
    checker_line(vec)
    # z32_limits is left out, because with every parity position punctured no
    # frame of it can converge
    for name in ("z16_mb3", "z20_shift19", "z64_crc", "z32_short_crc", "mb32_e640"):
        for _ in range(2):
            loopback_pair(vec, name, 4, 0, flip=0.01, erase=0.03)


def build_tx_rx_rate(vec):
    """Two TX rings, a line ring fed by loopback, a line ring and an RX_MEM ring."""
    checker_line(vec)
    names = ["z16_mb3", "z20_shift19", "z64_crc", "z24_adjacent"]
    for index in range(24):
        name = names[index % len(names)]
        tx_job(vec, name, 4, tdest=int(vec.rng.integers(0, 3)))
        tx_job(vec, name, 5, tdest=int(vec.rng.integers(4, 8)))
        vec.line_job(name, 1, flip=0.01, erase=0.02, max_iter=12)
        vec.mem_job(name, 2, flip=0.01, max_iter=12)
        if index % 3 == 0:
            loopback_pair(vec, name, 4, 0, flip=0.005, erase=0.02)


def build_tx_abort(vec):
    checker_line(vec)
    for group in (0, 1):
        for index in range(8):
            tx_job(vec, "mb32_e640" if index % 2 else "z64_crc", 4, group=group,
                   allow_abort=group == 0)

    # Group 2: the ring is aborted while the first job's last beat is offered, so
    # that job must complete OK and only the one behind it may end ABORTED
    tx_job(vec, "z64_crc", 4, group=2)
    tx_job(vec, "mb32_e640", 4, group=2, allow_abort=True)


def build_tx_read_errors(vec):
    """Payload reads answered with SLVERR or DECERR, early and late in the payload."""
    checker_line(vec)
    tx_job(vec, "uc1", 4)
    for resp in (RESP_SLVERR, RESP_DECERR):
        # Error on the first burst, before any beat can leave
        _, code = vec.code("z64_crc")
        addr = vec.alloc(4096)
        tx_error_range(vec, addr, 4096, resp)
        tx_job(vec, "z64_crc", 4, status=ST_DMA_READ_ERROR, in_addr=addr)
        tx_job(vec, "z64_crc", 4)

        # Error on the last burst of a use case 1 payload, answered late
        _, code = vec.code("uc1")
        nbytes = -(-code.payload_bits // 256) * 32
        addr = vec.alloc(nbytes + 4096)
        addr = (addr + 4095) // 4096 * 4096
        vec.next_addr = max(vec.next_addr, addr + nbytes + 32)
        tail = nbytes - 512
        job, payload, _ = tx_job(vec, "uc1", 4, status=ST_DMA_READ_ERROR, in_addr=addr)
        vec.preload(addr, payload_image(code, payload, vec.rng))
        tx_error_range(vec, addr + tail, 512, resp, delay=3000)
        tx_job(vec, "z16_mb3", 4)


def build_tx_reload(vec):
    """TX jobs on code 0 before and after it is recommitted with other content."""
    checker_line(vec)
    first_id, _ = vec.code("z20_shift19")
    for _ in range(3):
        tx_job(vec, "z20_shift19", 4, group=0)
    second_id, _ = vec.code("z64_crc")
    vec.lines.append(f"alias {second_id} {first_id}")
    for _ in range(3):
        tx_job(vec, "z64_crc", 4, group=1, as_id=first_id)
    tx_job(vec, "z16_mb3", 4, group=1)


# ARQ combining

def first_copy(vec, code, flip, erase):
    """Channel copy of a random codeword, as de-rate-matched line bits."""
    payload = vec.rng.integers(0, 2, code.payload_bits, dtype=np.uint8)
    sent = rate_match(code, encode(code, payload))
    hard = sent ^ (vec.rng.random(code.e) < flip).astype(np.uint8)
    erased = (vec.rng.random(code.e) < erase).astype(np.uint8)
    return sent, hard, erased


def combine_job(vec, name, ring, retry_hard, retry_erase, first_addr, first_image, group=0,
                max_iter=20, save=False, allow_abort=False, status=None):
    """Line frame combined with the first copy at first_addr."""
    code_id, code = vec.code(name)
    data, user = to_beats(retry_hard), to_beats(retry_erase)
    first = txn.from_column_words(first_image, code.nb, code.z)
    result = txn.expected_line_decode(code, data, user, max_iter, True, False, first_copy=first)
    chan_hard, chan_erase = txn.derate(code, data, user)
    merged_hard, merged_erase = txn.arq_merge(first[0], first[1], chan_hard, chan_erase)
    tag = int(vec.rng.integers(0, 1 << 32))
    out_addr = vec.alloc(len(result.output))
    save_addr = vec.alloc(code.nb * 64) if save else 0
    save_image = b""
    if save and result.status != "OK":
        save_image = txn.column_words(merged_hard, merged_erase)
    desc = vec.descriptor(code_id, max_iter, True, False, save, tag, out_addr, addr_in=first_addr,
                          addr_save=save_addr, combine=True)
    if status is None:
        expect = vec.cpl(txn.STATUS_CODES[result.status], result.iterations, code_id,
                         result.converged, code.crc, bool(result.crc_ok), tag, ring,
                         result.unsatisfied, result.corrected, result.erased, len(result.output))
        mask = FULL_256 & ~MASK_CORE & ~MASK_PHASE
        job = vec.emit_job(ring, KIND_LINE, group, desc, expect, mask, True, code_id, False,
                           allow_abort, out_addr, result.output, save_addr, save_image)
    else:
        expect = vec.cpl(status, 0, code_id, False, False, False, tag, ring, 0, 0, 0, 0)
        mask = FULL_256 & ~MASK_CORE & ~MASK_PHASE
        job = vec.emit_job(ring, KIND_LINE, group, desc, expect, mask, False, code_id, False,
                           allow_abort, out_addr, b"")
    vec.emit_frame(ring, group, job, data, user, False)
    return job, result, (chan_hard, chan_erase, first)


def build_arq_uc4(vec):
    """First copies that fail and are saved, then retransmissions that decode combined."""
    name = "z64_crc"
    code_id, code = vec.code(name)
    vec.code("z16_mb3")
    pairs = 0
    for _ in range(200):
        if pairs == 4:
            break
        sent, hard, erased = first_copy(vec, code, 0.04, 0.03)
        chan_hard, chan_erase = txn.derate(code, to_beats(hard), to_beats(erased))
        first = txn.expected_decode(code, chan_hard, chan_erase, 8, True)
        if first.status == "OK":
            continue
        save_image = txn.column_words(chan_hard, chan_erase)
        retry_hard = sent ^ (vec.rng.random(code.e) < 0.04).astype(np.uint8)
        retry_erase = (vec.rng.random(code.e) < 0.03).astype(np.uint8)
        data, user = to_beats(retry_hard), to_beats(retry_erase)
        alone = txn.expected_line_decode(code, data, user, 20, True)
        merged = txn.expected_line_decode(code, data, user, 20, True,
                                          first_copy=(chan_hard, chan_erase))
        if merged.status != "OK" or alone.status == "OK":
            continue
        first_job = vec.line_job(name, 0, max_iter=8, et=True, save=True, group=0,
                                 hard=hard, erased=erased)
        save_addr = job_save_addr(vec, first_job)
        combine_job(vec, name, 0, retry_hard, retry_erase, save_addr, save_image, group=1)
        vec.line_job("z16_mb3", 1, flip=0.01, group=0)
        vec.line_job("z16_mb3", 1, flip=0.01, group=1)
        pairs += 1
    assert pairs == 4, "too few first copies that fail and then decode combined"


def job_save_addr(vec, job):
    start = vec.lines.index(next(line for line in vec.lines if line.startswith(f"job {job} ")))
    return int(vec.lines[start + 1].split()[1], 16) >> 192 & ((1 << 64) - 1)


def merge_pattern(vec, code, rate):
    """First and retry channels with every merge case at a fraction of positions."""
    sent = rate_match(code, encode(code, vec.rng.integers(0, 2, code.payload_bits,
                                                          dtype=np.uint8)))
    first_hard, retry_hard = sent.copy(), sent.copy()
    first_erase = np.zeros(code.e, dtype=np.uint8)
    retry_erase = np.zeros(code.e, dtype=np.uint8)
    picked = vec.rng.random(code.e) < rate
    cases = vec.rng.integers(0, 16, code.e)
    first_erase[picked] = cases[picked] >> 3 & 1
    retry_erase[picked] = cases[picked] >> 2 & 1
    first_hard[picked] ^= (cases[picked] >> 1 & 1).astype(np.uint8)
    retry_hard[picked] ^= (cases[picked] & 1).astype(np.uint8)
    return first_hard, first_erase, retry_hard, retry_erase


def build_arq_merge(vec):
    """Every disagreement and erasure case, on shortened, punctured and odd-Z codes."""
    vec.code("z16_mb3")
    seen = np.zeros(16, dtype=np.int64)
    for name in ARQ_CODES:
        code_id, code = vec.code(name)
        for rate in (0.05, 0.2, 1.0):
            first_hard, first_erase, retry_hard, retry_erase = merge_pattern(vec, code, rate)
            first = txn.derate(code, to_beats(first_hard), to_beats(first_erase))
            image = bytearray(txn.column_words(*first))

            # Shortened and punctured positions of the first copy take random values
            full_hard, full_erase = first[0].reshape(-1).copy(), first[1].reshape(-1).copy()
            hidden = ~transmitted_mask(code)
            full_hard[hidden] = vec.rng.integers(0, 2, int(hidden.sum()))
            full_erase[hidden] = vec.rng.integers(0, 2, int(hidden.sum()))
            image = txn.column_words(full_hard.reshape(code.nb, code.z),
                                     full_erase.reshape(code.nb, code.z))
            addr = vec.alloc(len(image))
            vec.preload(addr, image)
            combine_job(vec, name, 0, retry_hard, retry_erase, addr, image,
                        save=bool(vec.rng.integers(0, 2)))
            seen += merge_combinations(first_hard, first_erase, retry_hard, retry_erase,
                                       np.ones(code.e, dtype=bool))
        vec.line_job("z16_mb3", 0, flip=0.01)
    assert (seen > 0).all(), f"merge cases not all reached: {seen}"


def build_arq_abort(vec):
    """Combined frames aborted while their first copies are still being read."""
    name = "mb32_e640"
    code_id, code = vec.code(name)
    for group in (0, 1):
        for _ in range(4):
            first_hard, first_erase, retry_hard, retry_erase = merge_pattern(vec, code, 0.05)
            image = txn.column_words(*txn.derate(code, to_beats(first_hard),
                                                 to_beats(first_erase)))
            addr = vec.alloc(len(image))
            vec.preload(addr, image)
            combine_job(vec, name, 0, retry_hard, retry_erase, addr, image, group=group,
                        allow_abort=group == 0)


def build_arq_read_errors(vec):
    """First-copy reads answered with SLVERR and DECERR."""
    name = "z64_crc"
    code_id, code = vec.code(name)
    for resp in (RESP_SLVERR, RESP_DECERR, None):
        first_hard, first_erase, retry_hard, retry_erase = merge_pattern(vec, code, 0.05)
        image = txn.column_words(*txn.derate(code, to_beats(first_hard), to_beats(first_erase)))
        addr = vec.alloc(4096)
        addr = (addr + 4095) // 4096 * 4096
        vec.next_addr = max(vec.next_addr, addr + 4096)
        vec.preload(addr, image)
        if resp is None:
            combine_job(vec, name, 0, retry_hard, retry_erase, addr, image)
        else:
            vec.lines.append(f"r {addr:012x} {addr + 4095:012x} {resp} 0")
            combine_job(vec, name, 0, retry_hard, retry_erase, addr, image,
                        status=ST_DMA_READ_ERROR)
        vec.line_job(name, 0, flip=0.01)


# Statistics

def build_stats_mixed(vec):
    """Good, failed, CRC error, erased, dropped and TX traffic with expected counters."""
    checker_line(vec)
    names = ["z16_mb3", "z64_crc", "z32_short_crc", "z24_adjacent"]
    for name in names:
        vec.code(name)
    for index in range(40):
        name = names[int(vec.rng.integers(0, len(names)))]
        choice = int(vec.rng.integers(0, 6))
        ring = int(vec.rng.integers(0, 2))
        if choice == 0:
            vec.line_job(name, ring, flip=0.12, max_iter=6)
        elif choice == 1:
            vec.line_job(name, ring, erase=0.3, flip=0.01, max_iter=12)
        elif choice == 2:
            vec.mem_job(name, 2, flip=0.02, erase=0.02, max_iter=12)
        elif choice == 3:
            tx_job(vec, name, 4)
        else:
            vec.line_job(name, ring, flip=0.02, erase=0.02, max_iter=int(vec.rng.integers(2, 20)))
    crc_error_job(vec, "z32_short_crc", 0)
    crc_error_job(vec, "z64_crc", 1)
    for ring in (3, 6):
        vec.drop_frame("z16_mb3", ring)
    vec.lines.append("stats")


def crc_error_job(vec, name, ring):
    """Line frame of a valid codeword whose CRC field is wrong, so it converges to CRC_ERROR."""
    code_id, code = vec.code(name)
    payload = vec.rng.integers(0, 2, code.payload_bits, dtype=np.uint8)
    info = np.zeros(code.k, dtype=np.uint8)
    info[:code.payload_bits] = payload
    info[code.payload_bits:code.payload_bits + 32] = vec.rng.integers(0, 2, 32)
    from crn_model import encode_info
    sent = rate_match(code, encode_info(code, info))
    job = vec.line_job(name, ring, max_iter=10, hard=sent, erased=np.zeros(code.e, dtype=np.uint8))
    return job


# Code reload under traffic

def add_code(vec, key, code):
    """Register a code made in memory, as vec.code does for a team code file."""
    code.base = vec.next_base
    vec.next_base += -(-code.count // 8) * 8
    vec.codes[key] = (len(vec.code_order), code)
    vec.code_order.append(key)
    vec.lines.append(f"code {vec.codes[key][0]} {code.z} {code.nb} {code.mb} {code.base} "
                     f"{code.count} {code.s} {code.p} {int(code.crc)} {code.weight_word():08x}")
    vec.lines.extend(f"e {word:07x}" for word in code.words())
    return vec.codes[key]


def build_code_reload(vec):
    """Jobs of one code id over a recommit, each with its expectation under both versions.

    Group 0 is sent on the old version and group 2 on the new one. Group 1 is
    in flight across the commit, so its frames are encoded with the old
    version but can be admitted under either.
    """
    checker_line(vec)
    old_id, old = vec.code("z64_crc")
    new_id, new = add_code(vec, "z64_crc_v2", variant_code(old, vec.rng))
    vec.code("z16_mb3")
    vec.lines.append(f"alias {new_id} {old_id}")
    for group in (0, 1, 2):
        sender = new if group == 2 else old
        for _ in range(6):
            reload_line_job(vec, old_id, (old, new), sender, 0, group)
            reload_tx_job(vec, old_id, (old, new), (old_id, new_id), 4, group)
    vec.lines.append("reload")


def reload_line_job(vec, code_id, versions, sender, ring, group):
    payload = vec.rng.integers(0, 2, sender.payload_bits, dtype=np.uint8)
    sent = rate_match(sender, encode(sender, payload))
    hard = sent ^ (vec.rng.random(sender.e) < 0.02).astype(np.uint8)
    erased = (vec.rng.random(sender.e) < 0.02).astype(np.uint8)
    data, user = to_beats(hard), to_beats(erased)
    max_iter = int(vec.rng.integers(8, 30))
    tag = int(vec.rng.integers(0, 1 << 32))
    results = [txn.expected_line_decode(code, data, user, max_iter, True) for code in versions]
    out_addr = vec.alloc(max(len(result.output) for result in results))
    desc = vec.descriptor(code_id, max_iter, True, False, False, tag, out_addr)
    entries = [vec.cpl(txn.STATUS_CODES[result.status], result.iterations, code_id,
                       result.converged, versions[0].crc, bool(result.crc_ok), tag, ring,
                       result.unsatisfied, result.corrected, result.erased, len(result.output))
               for result in results]
    mask = FULL_256 & ~MASK_CORE & ~MASK_PHASE
    job = vec.emit_job(ring, KIND_LINE, group, desc, entries[0], mask, True, code_id, False,
                       False, out_addr, results[0].output)
    vec.lines.append(f"alt {job}")
    vec.lines.append(f"x {entries[1]:064x} {mask:064x}")
    vec.emit_image("o", out_addr, results[1].output)
    vec.emit_frame(ring, group, job, data, user, False)
    return job


def reload_tx_job(vec, code_id, versions, records, ring, group):
    payload = vec.rng.integers(0, 2, versions[0].payload_bits, dtype=np.uint8)
    image = payload_image(versions[0], payload, vec.rng)
    in_addr = vec.alloc(len(image))
    vec.preload(in_addr, image)
    tag = int(vec.rng.integers(0, 1 << 32))
    tdest = int(vec.rng.integers(0, 8))
    desc = vec.descriptor(code_id, 10, True, False, False, tag, 0, addr_in=in_addr) | tdest << 16
    expect = vec.cpl(ST_OK, 0, code_id, False, False, False, tag, ring, 0, 0, 0, 0)
    mask = FULL_256 & ~MASK_CORE & ~MASK_PHASE
    job = vec.emit_job(ring, KIND_TX, group, desc, expect, mask, True, code_id, False, False, 0,
                       b"")
    for key, code, record in zip(("t", "talt"), versions, records):
        beats = egress_beats(code, payload)
        vec.lines.append(f"{key} {job} {tdest} {len(beats)} {record}")
        vec.lines.extend(f"b {beat:016x} 0" for beat in beats)
    return job


# Scrubber and reduced builds

def build_scrub_flip(vec):
    """Frames on the code whose first pool word the test flips, and on another code."""
    for _ in range(3):
        vec.line_job("z16_mb3", 0, flip=0.01)
        vec.line_job("z64_crc", 0, flip=0.01)


def unsupported_job(vec, name, ring, kind, combine=False):
    """Job that the reduced build completes with UNSUPPORTED, its line frame drained."""
    code_id, code = vec.code(name)
    tag = int(vec.rng.integers(0, 1 << 32))
    source = vec.alloc(code.nb * 64)
    out = vec.alloc(32)
    desc = vec.descriptor(code_id, 10, True, False, False, tag, 0 if kind == KIND_TX else out,
                          addr_in=source, combine=combine)
    expect = vec.cpl(ST_UNSUPPORTED, 0, code_id, False, False, False, tag, ring, 0, 0, 0, 0)
    job = vec.emit_job(ring, kind, 0, desc, expect, FULL_256 & ~MASK_CORE & ~MASK_PHASE, False,
                       code_id, False, False, out, b"")
    if kind == KIND_LINE:
        hard, erased = vec.channel(code, 0.01, 0.0)
        vec.emit_frame(ring, 0, job, to_beats(hard), to_beats(erased), False)
    return job


def build_tx_unsupported(vec):
    for index in range(4):
        unsupported_job(vec, "z64_crc", 4, KIND_TX)
        vec.line_job("z64_crc", 0, flip=0.01)
        vec.mem_job("z16_mb3", 1, flip=0.01)


def build_arq_unsupported(vec):
    for index in range(4):
        unsupported_job(vec, "z64_crc", 0, KIND_LINE, combine=True)
        vec.line_job("z64_crc", 0, flip=0.01)
        vec.mem_job("z16_mb3", 1, flip=0.01)


def build_stats_absent(vec):
    """Decoded frames with errors, whose corrected-bit count must read 0."""
    for index in range(4):
        vec.line_job("z64_crc", 0, flip=0.02, erase=0.02)
        vec.mem_job("z16_mb3", 1, flip=0.02)
    for number, line in enumerate(vec.lines):
        if line.startswith("x "):
            _, expect, mask = line.split()
            value = int(expect, 16) & ~(((1 << 32) - 1) << 128)
            vec.lines[number] = f"x {value:064x} {mask}"


TX_BUILDERS = {
    "tx_codes": build_tx_codes,
    "tx_uc1_cycles": build_tx_uc1_cycles,
    "tx_loopback": build_tx_loopback,
    "tx_rx_rate": build_tx_rx_rate,
    "tx_abort": build_tx_abort,
    "tx_read_errors": build_tx_read_errors,
    "tx_reload": build_tx_reload,
    "arq_uc4": build_arq_uc4,
    "arq_merge": build_arq_merge,
    "arq_abort": build_arq_abort,
    "arq_read_errors": build_arq_read_errors,
    "stats_mixed": build_stats_mixed,
    "code_reload": build_code_reload,
    "scrub_flip": build_scrub_flip,
    "tx_unsupported": build_tx_unsupported,
    "arq_unsupported": build_arq_unsupported,
    "stats_absent": build_stats_absent,
}
