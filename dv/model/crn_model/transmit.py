# Transmit jobs, ARQ patterns and statistics counters

import zlib
import numpy as np

from .code import CRC_BITS
from .encoder import bits_to_bytes, from_beats, transmitted_mask

BEAT_BYTES = 32

# Ring and core counter numbers of the statistics block
RING_FRAMES = 0
RING_GOOD = 1
RING_DECODE_FAIL = 2
RING_CRC_ERROR = 3
RING_DROPPED = 4
RING_ITERATIONS = 5
RING_CORRECTED = 6
RING_ERASURES = 7
CORE_FRAMES = 0
CORE_FAULTS = 1
COUNTER_MASK = (1 << 48) - 1


def payload_image(code, payload, rng):
    """Payload buffer of a TX job, filled with random bits past the payload."""
    data = bytearray(bits_to_bytes(payload)) if len(payload) else bytearray()
    used = len(payload)
    size = max(BEAT_BYTES, -(-len(data) // BEAT_BYTES) * BEAT_BYTES)
    noise = rng.integers(0, 256, size, dtype=np.uint8).tobytes()

    # Keep payload bits, randomize the rest of the last byte and every later byte
    image = bytearray(noise)
    for index, value in enumerate(data):
        keep = min(8, used - 8 * index)
        mask = (1 << keep) - 1
        image[index] = (value & mask) | (noise[index] & ~mask & 0xFF)
    return bytes(image)


def codeword_positions(code, beats):
    """Known codeword positions from egress beats: (bits, known mask) of length N."""
    mask = transmitted_mask(code)
    bits = np.zeros(code.n, dtype=np.uint8)
    bits[mask] = from_beats(beats, code.e)
    known = mask.copy()
    known[code.k - code.s:code.k] = True
    return bits, known


# Parts of the H check that depend on the code only, built once per process
_H_CHECKS = {}


def _h_check(code):
    """GF(2) field and the frame-independent parts of the H check of one code."""
    key = (code.z, code.nb, code.mb, code.s, code.p,
           tuple(tuple(tuple(entry) for entry in layer) for layer in code.layers))
    if key in _H_CHECKS:
        return _H_CHECKS[key]
    import galois
    gf2 = galois.GF(2)
    known = transmitted_mask(code)
    known[code.k - code.s:code.k] = True
    check = {"gf2": gf2}
    if code.n <= 4096:
        h = gf2(code.parity_check_matrix())
        check["h_known"] = h[:, known]
        unknown = h[:, ~known]
        # The unknown positions can match the syndrome exactly when it lies in
        # their column space, so when every vector of their left null space
        # is orthogonal to it. That is the rank test of the unknown columns
        # with and without the syndrome, with the elimination done once.
        if unknown.shape[1]:
            check["null"] = unknown.left_null_space()
    _H_CHECKS[key] = check
    return check


def galois_check(code, beats):
    """Check an egress frame against H over GF(2) with galois.

    Returns (consistent, crc_state), where consistent says that some codeword
    agrees with every transmitted and shortened position, and crc_state is None
    when the code has no CRC or the CRC field is punctured.
    """
    check = _h_check(code)
    gf2 = check["gf2"]
    bits, known = codeword_positions(code, beats)
    if code.n <= 4096:
        syndrome = check["h_known"] @ gf2(bits[known])
        if "null" not in check:
            consistent = not np.asarray(syndrome).any()
        else:
            consistent = not np.asarray(check["null"] @ syndrome).any()
    else:
        # Layer by layer, each lane's check adds the Z-bit block of every
        # column of the layer rotated by its shift
        if not known.all():
            raise ValueError("punctured codes above N = 4096 are not checked")
        consistent = True
        blocks = gf2(bits).reshape(code.nb, code.z)
        for layer in code.layers:
            lanes = gf2.Zeros(code.z)
            for column, shift in layer:
                lanes += np.roll(blocks[column], -shift)
            consistent &= not np.asarray(lanes).any()

    crc_state = None
    field = code.payload_bits
    if code.crc and transmitted_mask(code)[:field + CRC_BITS].all():
        payload = bits_to_bytes(bits[:field])
        carried = int.from_bytes(bits_to_bytes(bits[field:field + CRC_BITS]), "little")
        crc_state = carried == (zlib.crc32(payload) & 0xFFFFFFFF)
    return bool(consistent), crc_state


def merge_combinations(first_hard, first_erase, retry_hard, retry_erase, mask):
    """Count each of the 16 (first erase, retry erase, first hard, retry hard) cases."""
    index = (np.asarray(first_erase, dtype=np.int64) << 3 | np.asarray(retry_erase, dtype=np.int64) << 2
             | np.asarray(first_hard, dtype=np.int64) << 1 | np.asarray(retry_hard, dtype=np.int64))
    return np.bincount(index.reshape(-1)[mask], minlength=16)


def ring_counters(completions, drops=0):
    """Ring counters from the ring's completion entries (unpacked) and its drops.

    A frame counts as completed for every completion entry. Good, decode
    failure and CRC error count the decode outcome by status, and the
    iteration, corrected-bit and erasure sums add the entry fields.
    """
    counts = [0] * 8
    for entry in completions:
        counts[RING_FRAMES] += 1
        counts[RING_GOOD] += int(entry.status == 0)
        counts[RING_DECODE_FAIL] += int(entry.status == 1)
        counts[RING_CRC_ERROR] += int(entry.status == 2)
        counts[RING_ITERATIONS] += entry.iterations
        counts[RING_CORRECTED] += entry.corrected
        counts[RING_ERASURES] += entry.erased
    counts[RING_DROPPED] = drops
    return [value & COUNTER_MASK for value in counts]


def variant_code(code, rng, name=None):
    """Same geometry with new information shifts and weights, so H and decoding differ."""
    import dataclasses
    layers = [[(column, int(rng.integers(0, code.z)) if column < code.kb else shift)
               for column, shift in layer] for layer in code.layers]
    weights = tuple(int(w) for w in rng.integers(1, 4, len(code.weights)))
    return dataclasses.replace(code, name=name or code.name + "_v2", layers=layers,
                               weights=weights)
