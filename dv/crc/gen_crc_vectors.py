#!/usr/bin/env python3
# CRC-32 unit test vectors from zlib
"""Write random messages and their zlib CRC-32 for tb_crn_crc32.

Each vector is a line "<bytes> <crc>" followed by ceil(bytes/32) lines of
256-bit words in hex, byte 0 in bits 7:0, bytes past the end zero.
"""

import argparse
import random
import zlib

WORD_BYTES = 32


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=300)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    # Cover every tail length, then random lengths up to 4 KB
    lengths = list(range(1, 2 * WORD_BYTES + 2)) + [4092, 3324 - 4]
    while len(lengths) < args.count:
        lengths.append(rng.randint(1, 4096))

    with open(args.out, "w") as out:
        out.write(f"{len(lengths)}\n")
        for length in lengths:
            data = bytes(rng.getrandbits(8) for _ in range(length))
            out.write(f"{length} {zlib.crc32(data) & 0xFFFFFFFF:08x}\n")
            for start in range(0, length, WORD_BYTES):
                word = data[start:start + WORD_BYTES].ljust(WORD_BYTES, b"\0")
                out.write(f"{int.from_bytes(word, 'little'):064x}\n")
    print(f"wrote {len(lengths)} CRC vectors to {args.out}")


if __name__ == "__main__":
    main()
