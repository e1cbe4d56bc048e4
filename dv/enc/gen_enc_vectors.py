#!/usr/bin/env python3
# Encoder core vectors from the reference model
"""Write encoder core vectors for tb_crn_enc_core from every team code.

Per code: a line "code <name> <z> <k_b> <m_b> <r> <x> <frames> <timed>", then
k_b lines "slots <count> (<row> <shift>)*8" of the column-ordered table, then
per frame k_b lines of information columns and n_b lines of expected codeword
columns, each a 256-bit lane vector in hex with lane 0 in bit 0.
"""

import argparse
import glob
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))

from crn_model.code import read_code  # noqa: E402
from crn_model.encoder import encode, syndrome  # noqa: E402

LANES = 256
SLOTS = 8
CASES = os.path.join(HERE, "..", "tests", "cases")


def lanes_hex(bits):
    value = 0
    for lane, bit in enumerate(bits):
        value |= int(bit) << lane
    return f"{value:0{LANES // 4}x}"


def column_table(code):
    table = [[] for _ in range(code.kb)]
    for row, layer in enumerate(code.layers):
        for column, shift in layer:
            if column < code.kb:
                table[column].append((row, shift))
    return table


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--frames", type=int, default=3)
    parser.add_argument("--only", default="", help="comma-separated code names")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    paths = sorted(glob.glob(os.path.join(CASES, "*.code")))
    wanted = [name for name in args.only.split(",") if name]
    codes = [read_code(path) for path in paths]
    if wanted:
        codes = [code for code in codes if code.name in wanted]
    if not codes:
        print("no codes selected")
        return 1

    with open(args.out, "w") as out:
        out.write(f"{len(codes)}\n")
        for code in codes:
            r, x = code.dual_diagonal()
            timed = int(code.z == LANES)
            out.write(f"code {code.name} {code.z} {code.kb} {code.mb} {r} {x} "
                      f"{args.frames} {timed}\n")
            for slots in column_table(code):
                assert len(slots) <= SLOTS, f"{code.name}: column degree above {SLOTS}"
                fields = [f"{row} {shift}" for row, shift in slots]
                fields += ["0 0"] * (SLOTS - len(slots))
                out.write(f"slots {len(slots)} " + " ".join(fields) + "\n")

            # Random payloads plus one of all ones
            payloads = [rng.integers(0, 2, code.payload_bits, dtype=np.uint8)
                        for _ in range(args.frames - 1)]
            payloads.append(np.ones(code.payload_bits, dtype=np.uint8))
            for payload in payloads:
                word = encode(code, payload)
                assert syndrome(code, word) == 0, f"{code.name}: model codeword fails H"
                columns = word.reshape(code.nb, code.z)
                for column in range(code.kb):
                    out.write(lanes_hex(columns[column]) + "\n")
                for column in range(code.nb):
                    out.write(lanes_hex(columns[column]) + "\n")
            print(f"{code.name}: z {code.z} k_b {code.kb} m_b {code.mb} r {r} x {x}, "
                  f"{args.frames} frames")
    print(f"wrote {len(codes)} codes to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
