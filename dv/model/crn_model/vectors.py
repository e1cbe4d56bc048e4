# Decoder-core vector files

import os

import numpy as np

from .decoder import decode
from .encoder import encode, transmitted_mask

LANES = 256


def lanes_to_int(bits):
    value = 0
    for lane in np.nonzero(np.asarray(bits))[0]:
        value |= 1 << int(lane)
    return value


def make_frame(code, rng, flip, erase, payload=None):
    """Noisy de-rate-matched frame as n_b x Z hard and erase arrays, and the codeword.

    Transmitted positions are flipped and erased at the given rates. Shortened
    positions are hard 0 not erased, punctured positions hard 0 erased.
    """
    if payload is None:
        payload = rng.integers(0, 2, code.payload_bits, dtype=np.uint8)
    codeword = encode(code, payload)
    mask = transmitted_mask(code)
    hard = codeword ^ (rng.random(code.n) < flip).astype(np.uint8)
    erased = (rng.random(code.n) < erase).astype(np.uint8)
    hard[~mask] = 0
    erased[~mask] = 0
    erased[code.n - code.p:] = 1
    return hard.reshape(code.nb, code.z), erased.reshape(code.nb, code.z), codeword


def write_case(directory, code, hard, erase, max_iter, et_en):
    """Write code.hex, frame.hex, expect.hex and result.hex; return the decode result."""
    os.makedirs(directory, exist_ok=True)
    result = decode(code, hard, erase, max_iter, et_en, keep_decisions=True)

    # Code parameters and entries
    words = [code.z, code.nb, code.mb, code.count, code.s, code.p, int(code.crc),
             code.weight_word()] + code.words()
    with open(os.path.join(directory, "code.hex"), "w") as handle:
        handle.writelines(f"{word:08x}\n" for word in words)

    # Channel words, erasure flags in the upper half
    with open(os.path.join(directory, "frame.hex"), "w") as handle:
        for column in range(code.nb):
            value = (lanes_to_int(erase[column]) << LANES) | lanes_to_int(hard[column])
            handle.write(f"{value:0128x}\n")

    # Decision bits after every executed iteration
    with open(os.path.join(directory, "expect.hex"), "w") as handle:
        for bits in result.decisions:
            for column in range(code.nb):
                handle.write(f"{lanes_to_int(bits[column]):064x}\n")

    # Iteration summary
    words = [max_iter, int(bool(et_en)), result.iterations, int(result.converged),
             result.last_unsatisfied, code.count * result.iterations]
    for unsatisfied, changed in zip(result.unsatisfied, result.changed):
        words.extend([unsatisfied, changed])
    with open(os.path.join(directory, "result.hex"), "w") as handle:
        handle.writelines(f"{word:08x}\n" for word in words)
    return result


def read_hex(path):
    with open(path) as handle:
        return [int(line, 16) for line in handle if line.strip()]
