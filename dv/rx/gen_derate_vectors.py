#!/usr/bin/env python3
# De-rate-matching vector generator
"""Write gearbox test vectors from the reference model's de-rate function.

The output is generated and never committed. Each case is a header line
"C z n_b m_b shorten puncture beats", one "B hard erase" line per line beat
and one "W column hard erase" line per column word, and the file ends with "E".
"""
import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
from crn_model import txn  # noqa: E402
from crn_model.code import Code  # noqa: E402

# Geometries (z, n_b, m_b) from the smallest lifting to the largest code
GEOMETRIES = [
    (16, 4, 3), (20, 8, 3), (24, 10, 4), (32, 6, 3), (64, 5, 3), (100, 6, 3), (128, 6, 3),
    (256, 4, 3), (36, 12, 5), (252, 5, 3), (256, 128, 24), (20, 24, 6), (44, 30, 8),
]


def lanes_to_int(bits):
    return int("".join(str(b) for b in bits[::-1]), 2)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True, help="vector file to write")
    parser.add_argument("--cases", type=int, default=60)
    parser.add_argument("--seed", type=int, default=7)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    with open(args.out, "w") as out:
        for case in range(args.cases):
            z, n_b, m_b = GEOMETRIES[case % len(GEOMETRIES)]
            n = n_b * z
            k = (n_b - m_b) * z

            # Pick shortening and puncturing, with zero and the limits often
            shorten = min(rng.choice([0, 0, rng.randrange(0, k + 1), k, rng.randrange(0, z + 1)]), k)
            puncture = rng.choice([0, 0, rng.randrange(0, n - k + 1), rng.randrange(0, z + 1), n - k])
            puncture = min(puncture, n - k)
            if shorten + puncture >= n:
                puncture = 0

            # Run the model on random beats
            code = Code(name="t", z=z, nb=n_b, mb=m_b, layers=[], s=shorten, p=puncture)
            beats = txn.beat_count(code)
            data = [rng.getrandbits(64) for _ in range(beats)]
            user = [rng.getrandbits(64) & rng.getrandbits(64) for _ in range(beats)]
            hard, erase = txn.derate(code, data, user)

            out.write(f"C {z} {n_b} {m_b} {shorten} {puncture} {beats}\n")
            for d, u in zip(data, user):
                out.write(f"B {d:016x} {u:016x}\n")
            for col in range(n_b):
                out.write(f"W {col} {lanes_to_int(hard[col]):064x} {lanes_to_int(erase[col]):064x}\n")
            print(f"case {case}: z={z} n_b={n_b} shorten={shorten} puncture={puncture} beats={beats}")
        out.write("E\n")
    print(f"wrote {args.cases} cases to {args.out}")


if __name__ == "__main__":
    main()
