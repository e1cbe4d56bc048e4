#!/usr/bin/env python3
# Top-level gate-level vector

"""Writes the code, line frame, TX payload and expected results of tb_gls_top.

Run from the repository root:
    python3 dv/gls/gen_top_vector.py OUTDIR [CODE]
"""

import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from crn_model import read_code, txn  # noqa: E402
from crn_model.encoder import bits_to_bytes, egress_beats, rate_match, encode, to_beats  # noqa: E402

CASES = os.path.join(ROOT, "dv", "tests", "cases")
SEED = 20
FLIPS = 2
ERASURES = 3
MAX_ITER = 12
RX_TAG = 0x5EED_0001
TX_TAG = 0x5EED_0002
TX_DEST = 5


def write_hex(path, values, width):
    digits = width // 4
    with open(path, "w") as stream:
        for value in values:
            stream.write(f"{value:0{digits}x}\n")


def words_256(data):
    return [int.from_bytes(data[offset:offset + 32], "little") for offset in range(0, len(data), 32)]


def main():
    if len(sys.argv) not in (2, 3):
        print(__doc__)
        return 2
    out = sys.argv[1]
    name = sys.argv[2] if len(sys.argv) == 3 else "z16_mb3"
    os.makedirs(out, exist_ok=True)
    rng = np.random.default_rng(SEED)
    code = read_code(os.path.join(CASES, name + ".code"))

    # Line frame with a few flipped and erased positions
    payload = rng.integers(0, 2, code.payload_bits, dtype=np.uint8)
    sent = rate_match(code, encode(code, payload))
    hard = sent.copy()
    positions = rng.choice(code.e, FLIPS + ERASURES, replace=False)
    hard[positions[:FLIPS]] ^= 1
    erased = np.zeros(code.e, dtype=np.uint8)
    erased[positions[FLIPS:]] = 1
    rx_data = to_beats(hard)
    rx_user = to_beats(erased)
    result = txn.expected_line_decode(code, rx_data, rx_user, MAX_ITER, True)
    if result.status != "OK":
        print(f"gen_top_vector: model gives {result.status} for the line frame")
        return 1

    # TX payload, zero past the payload bits
    tx_payload = rng.integers(0, 2, code.payload_bits, dtype=np.uint8)
    tx_image = bits_to_bytes(tx_payload)
    tx_image += bytes((-len(tx_image)) % 32)
    tx_beats = egress_beats(code, tx_payload)

    # Parameters in the order the testbench reads them
    status = txn.STATUS_CODES[result.status]
    first_word = (status | result.iterations << 8 | int(result.converged) << 28
                  | int(code.crc) << 29 | int(bool(result.crc_ok)) << 30)
    params = [
        code.z, code.nb, code.mb, code.base, code.count, code.s, code.p, int(code.crc),
        code.weight_word(), len(rx_data), len(tx_beats), MAX_ITER, RX_TAG, first_word,
        result.unsatisfied, result.corrected, result.erased, len(result.output),
        len(result.output) // 32, TX_TAG, TX_DEST, len(tx_image) // 32,
    ]
    write_hex(os.path.join(out, "params.hex"), params, 32)
    write_hex(os.path.join(out, "entries.hex"), code.words(), 32)
    write_hex(os.path.join(out, "rx_data.hex"), rx_data, 64)
    write_hex(os.path.join(out, "rx_user.hex"), rx_user, 64)
    write_hex(os.path.join(out, "rx_output.hex"), words_256(result.output), 256)
    write_hex(os.path.join(out, "tx_payload.hex"), words_256(tx_image), 256)
    write_hex(os.path.join(out, "tx_beats.hex"), tx_beats, 64)
    print(f"gen_top_vector: {name}, {len(rx_data)} line beats, {result.iterations} iterations, "
          f"{result.corrected} corrected, {len(tx_beats)} TX beats -> {out}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
