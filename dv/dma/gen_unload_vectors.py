#!/usr/bin/env python3
# Unload unit test vectors from the reference model
"""Write random unload cases with their expected output, saved copy and record.

Expected values come from the transaction model (output packing, CRC-32 by
zlib, corrected-bit count, column-word image), never from the RTL.
"""

import argparse
import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from crn_model.code import Code, CRC_BITS  # noqa: E402
from crn_model.encoder import crc32_bits, transmitted_mask  # noqa: E402
from crn_model import txn  # noqa: E402

STATUS = {"OK": 0, "DECODE_FAIL": 1, "CRC_ERROR": 2, "DMA_WRITE_ERROR": 8}
BEAT_BYTES = 32
LANES = 256


def random_code(rng, index):
    """Code geometry inside the specification's limits, corner cases first."""
    while True:
        z = rng.choice([16, 20, 24, 28, 32, 64, 100, 128, 252, 256]) if index > 3 else [256, 16, 20, 256][index]
        nb_max = min(128, 32768 // z)
        nb = rng.randint(4, nb_max) if index != 0 else 128
        mb = rng.randint(3, min(32, nb - 1))
        k = (nb - mb) * z
        n = nb * z
        crc = rng.random() < 0.6
        if index == 4:
            # Every information bit shortened, so the output is empty
            return Code(name=f"case{index}", z=z, nb=nb, mb=mb, layers=[], s=k, p=0, crc=False)
        if crc and k < 40:
            continue
        if crc:
            # Payload length a multiple of 8 and at least 8. Below K = 48 the
            # draw range would be empty, so shortening starts at 0.
            s = rng.randint(0, max(0, k - 48))
            s += (k - s - CRC_BITS) % 8
        else:
            s = rng.choice([0, 0, rng.randint(0, k - 1)])
        p = rng.choice([0, rng.randint(0, max(0, n - s - 1) // 4)])
        if s + p >= n:
            continue
        return Code(name=f"case{index}", z=z, nb=nb, mb=mb, layers=[], s=s, p=p, crc=crc)


def beats_of(data):
    return [int.from_bytes(data[i:i + BEAT_BYTES], "little") for i in range(0, len(data), BEAT_BYTES)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=40)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    np_rng = np.random.default_rng(args.seed)

    lines = [str(args.count)]
    for index in range(args.count):
        code = random_code(rng, index)
        n, z = code.n, code.z
        hard = np_rng.integers(0, 2, n, dtype=np.uint8)
        erase = (np_rng.random(n) < 0.05).astype(np.uint8)
        erase[n - code.p:] = 1
        flips = (np_rng.random(n) < 0.03).astype(np.uint8)
        dec = hard ^ flips
        converged = rng.random() < 0.7
        whole = rng.random() < 0.3
        save = rng.random() < 0.5
        fault = rng.random() < 0.08
        wr_error = rng.random() < 0.08

        # Most CRC frames carry a valid field, some a broken one
        if code.crc:
            field = code.payload_bits
            dec[field:field + CRC_BITS] = crc32_bits(dec[:field])
            if rng.random() < 0.3:
                dec[field + rng.randrange(CRC_BITS)] ^= 1

        crc_ok = txn.crc_matches(code, dec)
        good = not fault and converged and crc_ok is not False
        output = txn.pack_output(txn.output_bits(code, dec, whole))
        corrected = txn.corrected_bits(code, dec, hard, erase)
        erasures = int((transmitted_mask(code) & erase.astype(bool)).sum())
        saved = b""
        if not good and save:
            saved = txn.column_words(hard.reshape(code.nb, z), erase.reshape(code.nb, z), LANES)

        # A faulted unload is killed by the dispatcher before its record, so
        # a record that this bench takes without a kill keeps the other outcomes.
        # An empty output without a saved copy makes no write, so no write error.
        if wr_error and (output or saved):
            status = "DMA_WRITE_ERROR"
        elif not converged:
            status = "DECODE_FAIL"
        elif crc_ok is False:
            status = "CRC_ERROR"
        else:
            status = "OK"

        iterations = rng.randint(1, 255)
        unsat = 0 if converged else rng.randint(1, 5000)
        core = rng.randrange(4)
        tag = rng.getrandbits(32)
        lines.append(" ".join(str(v) for v in [
            z, code.nb, code.mb, code.s, code.p, int(code.crc), int(whole), int(save),
            int(converged), iterations, unsat, int(fault), int(wr_error), core, tag]))
        for column in range(code.nb):
            words = []
            for plane in (dec, hard, erase):
                bits = np.zeros(LANES, dtype=np.uint8)
                bits[:z] = plane[column * z:(column + 1) * z]
                words.append(f"{int.from_bytes(np.packbits(bits, bitorder='little').tobytes(), 'little'):064x}")
            lines.append(" ".join(words))
        out_beats = beats_of(output)
        save_beats = beats_of(saved)
        lines.append(" ".join(str(v) for v in [
            STATUS[status], int(code.crc), int(bool(crc_ok)), corrected, erasures, len(output),
            len(out_beats), len(save_beats)]))
        lines += [f"{b:064x}" for b in out_beats]
        lines += [f"{b:064x}" for b in save_beats]

    with open(args.out, "w") as out:
        out.write("\n".join(lines) + "\n")
    print(f"wrote {args.count} unload cases to {args.out}")


if __name__ == "__main__":
    main()
