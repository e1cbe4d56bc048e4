#!/usr/bin/env python3
# ARQ combiner vector generator
"""Write combiner test vectors from the reference model's de-rate and merge functions.

The output is generated and never committed. Each case is a header line
"C z n_b m_b shorten puncture beats combine", one "B hard erase" line per line
beat, one "F column hard erase" line per first-copy column word and one
"W column hard erase" line per expected column word. The file ends with "E".
A case with combine 0 has no first copy and expects the line columns as they
are.
"""
import argparse
import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
from crn_model import txn  # noqa: E402
from crn_model.code import Code  # noqa: E402

# Geometries (z, n_b, m_b), the use-case code last so that its case is easy to find
GEOMETRIES = [
    (16, 4, 3), (20, 8, 3), (32, 6, 3), (64, 5, 3), (100, 6, 3), (128, 6, 3), (256, 4, 3),
    (36, 12, 5), (252, 5, 3), (44, 30, 8), (256, 128, 24),
]


def lanes_to_int(bits):
    return int("".join(str(int(b)) for b in bits[::-1]), 2)


def pick_lengths(rng, z, n_b, m_b):
    n = n_b * z
    k = (n_b - m_b) * z
    shorten = min(rng.choice([0, 0, rng.randrange(0, k + 1), rng.randrange(0, z + 1)]), k)
    puncture = rng.choice([0, 0, rng.randrange(0, n - k + 1), rng.randrange(0, z + 1), n - k])
    puncture = min(puncture, n - k)
    if shorten + puncture >= n:
        puncture = 0
    return shorten, puncture


def random_first_copy(rng, code):
    """A first copy as a sender would store it, erasures dense in places."""
    seed = rng.getrandbits(32)
    gen = np.random.default_rng(seed)
    hard = gen.integers(0, 2, (code.nb, code.z), dtype=np.uint8)
    density = gen.choice([0.0, 0.1, 0.5, 1.0])
    erase = (gen.random((code.nb, code.z)) < density).astype(np.uint8)
    return hard, erase


def write_case(out, code, beats, combine, first, expected):
    data, user = beats
    out.write(f"C {code.z} {code.nb} {code.mb} {code.s} {code.p} {len(data)} {int(combine)}\n")
    for d, u in zip(data, user):
        out.write(f"B {d:016x} {u:016x}\n")
    if combine:
        for col in range(code.nb):
            out.write(f"F {col} {lanes_to_int(first[0][col]):064x} "
                      f"{lanes_to_int(first[1][col]):064x}\n")
    for col in range(code.nb):
        out.write(f"W {col} {lanes_to_int(expected[0][col]):064x} "
                  f"{lanes_to_int(expected[1][col]):064x}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True, help="vector file to write")
    parser.add_argument("--cases", type=int, default=40)
    parser.add_argument("--seed", type=int, default=11)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    previous = None
    with open(args.out, "w") as out:
        for case in range(args.cases):
            # Every fourth case retransmits the previous combined frame's code
            # with that frame's channel copy as its first copy
            chained = case % 4 == 3 and previous is not None
            if chained:
                code, first = previous
            else:
                z, n_b, m_b = GEOMETRIES[case % len(GEOMETRIES)]
                shorten, puncture = pick_lengths(rng, z, n_b, m_b)
                if n_b == 128:
                    shorten, puncture = 0, 0
                code = Code(name="t", z=z, nb=n_b, mb=m_b, layers=[], s=shorten, p=puncture)
                first = random_first_copy(rng, code)
            combine = chained or case % 5 != 1

            # Run the model on random line beats
            count = txn.beat_count(code)
            data = [rng.getrandbits(64) for _ in range(count)]
            user = [rng.getrandbits(64) & rng.getrandbits(64) & rng.getrandbits(64)
                    for _ in range(count)]
            hard, erase = txn.derate(code, data, user)
            if combine:
                expected = txn.arq_merge(first[0], first[1], hard, erase)
                previous = (code, expected)
            else:
                expected = (hard, erase)

            write_case(out, code, (data, user), combine, first, expected)
            print(f"case {case}: z={code.z} n_b={code.nb} shorten={code.s} "
                  f"puncture={code.p} beats={count} combine={int(combine)} "
                  f"chained={int(chained)}")
        out.write("E\n")
    print(f"wrote {args.cases} cases to {args.out}")


if __name__ == "__main__":
    main()
