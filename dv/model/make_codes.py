#!/usr/bin/env python3
# Team code generator

"""Writes the team's codes into dv/tests/cases/ with fixed seeds.

Every code is validated, checked for its column order and, where asked, for
4-cycles before it is written. Run from the repository root:
    python3 dv/model/make_codes.py [--out dv/tests/cases]
"""

import argparse
import os
import sys

import galois
import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from crn_model import colorder, construct  # noqa: E402
from crn_model.code import (POOL_ENTRIES, REGION_ALIGN, RULE_TEXT, has_four_cycle,  # noqa: E402
                            write_code)

DEFAULT_WEIGHTS = (2, 2, 1, 1, 1, 1, 1, 1, 0, 0, 0, 0, 0, 0, 0, 0)


def use_case_1(rng):
    # 89 columns of degree 4 and 15 of degree 5 fill 23 rows of 18 and row r of 17
    mb, kb, z = 24, 104, 256
    degrees = [4] * kb
    for column in range(0, 105, 7):
        degrees[column] = 5
    rows_of = construct.stride_rows(degrees, mb, 5)
    fill = np.zeros(mb, dtype=int)
    for rows in rows_of:
        fill[rows] += 1
    r = int(np.argmin(fill))
    code = construct.build_code("uc1", z, mb, kb, rows_of, r, 1, rng, weights=DEFAULT_WEIGHTS)
    return code, True


def z16_mb3(rng):
    mb, kb, z = 3, 7, 16
    degrees = [3, 3, 3, 2, 2, 2, 2]
    rows_of = construct.assign_rows(degrees, [5, 6, 6], rng)
    code = construct.build_code("z16_mb3", z, mb, kb, rows_of, 1, 5, rng,
                                weights=DEFAULT_WEIGHTS)
    return code, True


def z20_shift19(rng):
    mb, kb, z = 4, 10, 20
    degrees = [3, 3, 3, 3, 2, 2, 2, 2, 3, 3]
    rows_of = construct.assign_rows(degrees, [7, 6, 7, 6], rng)
    code = construct.build_code("z20_shift19", z, mb, kb, rows_of, 1, 19, rng, preferred=19,
                                s=0, p=20, crc=True, weights=DEFAULT_WEIGHTS)
    return code, True


def mb32_e640(rng):
    # 32 layers of degree 20 give the 640-entry limit, and column 0 has degree 8
    mb, kb, z = 32, 96, 16
    degrees = [8] + [6] * 92 + [5] * 3
    capacity = [18] * mb
    capacity[7] = 17
    rows_of = construct.assign_rows(degrees, capacity, rng)
    code = construct.build_code("mb32_e640", z, mb, kb, rows_of, 7, 3, rng, avoid_cycles=False,
                                s=16, p=32, crc=True, weights=DEFAULT_WEIGHTS)
    return code, True


def z24_adjacent(rng):
    # Column 0 sits in every layer, last in even layers and first in odd ones
    mb, kb, z = 8, 10, 24
    degrees = [8] + [4] * 4 + [3] * 5
    capacity = [5] * mb
    capacity[3] = 4
    rows_of = construct.assign_rows(degrees, capacity, rng)
    code = construct.build_code("z24_adjacent", z, mb, kb, rows_of, 3, 7, rng, avoid_cycles=False,
                                weights=DEFAULT_WEIGHTS)
    for row, layer in enumerate(code.layers):
        entry = next(item for item in layer if item[0] == 0)
        layer.remove(entry)
        if row % 2 == 0:
            layer.append(entry)
        else:
            layer.insert(0, entry)
    return code, False


def z32_family(rng):
    mb, kb, z = 4, 8, 32
    degrees = [3, 3, 3, 3, 2, 2, 2, 2]
    rows_of = construct.assign_rows(degrees, [5, 5, 5, 5], rng)
    base = construct.build_code("z32", z, mb, kb, rows_of, 2, 9, rng, weights=DEFAULT_WEIGHTS)
    layers = colorder.order_layers(base)
    codes = []
    k, n = base.k, base.n
    # Puncturing stays inside the parity part (P at most N - K)
    for name, s, p, crc in (("z32_short_crc", k - 40, 0, True),
                            ("z32_short_all", k, 0, False),
                            ("z32_limits", k - 40, n - k, True),
                            ("z32_punct_max", 0, n - k, False)):
        code = construct.Code(name=name, z=z, nb=base.nb, mb=mb, layers=layers, s=s, p=p,
                              crc=crc, weights=DEFAULT_WEIGHTS)
        codes.append((code, False))
    return codes


def z64_crc(rng):
    mb, kb, z = 6, 18, 64
    degrees = [4] * 6 + [3] * 12
    rows_of = construct.assign_rows(degrees, [10, 10, 10, 10, 10, 10], rng)
    code = construct.build_code("z64_crc", z, mb, kb, rows_of, 2, 33, rng, s=64, p=64, crc=True,
                                weights=DEFAULT_WEIGHTS)
    return code, True


def z64_e512(rng):
    # 32 layers of 16 entries, 512 in all, for transmit table builds longer than a frame
    mb, kb, z = 32, 96, 64
    degrees = [5] * 63 + [4] * 33
    capacity = [14] * mb
    capacity[11] = 13
    rows_of = construct.assign_rows(degrees, capacity, rng)
    code = construct.build_code("z64_e512", z, mb, kb, rows_of, 11, 21, rng, crc=True,
                                weights=DEFAULT_WEIGHTS)
    return code, True


def z16_kb5(rng):
    # Five information columns, the fewest that fill layers 0 and m_b - 1 to seven entries
    mb, kb, z = 3, 5, 16
    degrees = [3, 3, 3, 3, 2]
    rows_of = construct.assign_rows(degrees, [5, 4, 5], rng)
    code = construct.build_code("z16_kb5", z, mb, kb, rows_of, 1, 3, rng, avoid_cycles=False,
                                weights=DEFAULT_WEIGHTS)
    return code, True


def rank_check(code):
    """GF(2) rank of H by galois; above N = 4,096 the parity part alone, which decides it."""
    h = code.parity_check_matrix()
    part = h if code.n <= 4096 else h[:, code.k:]
    return int(np.linalg.matrix_rank(galois.GF(2)(part))) == code.mb * code.z


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default=os.path.join("dv", "tests", "cases"))
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    builders = [use_case_1, z16_mb3, z20_shift19, mb32_e640, z24_adjacent, z32_family, z64_crc,
                z64_e512, z16_kb5]
    failures = 0
    next_base = 0
    for seed, builder in enumerate(builders, 1):
        rng = np.random.default_rng(1000 + seed)
        made = builder(rng)
        made = made if isinstance(made, list) else [made]
        for code, reorder in made:
            # Apply the column-order tool unless the order is the point of the code
            if reorder:
                code.layers = colorder.order_layers(code, seed=seed)

            # Give every code its own pool region, the largest one ending at the pool's end
            if code.name == "mb32_e640":
                code.base = POOL_ENTRIES - code.count
            else:
                code.base = next_base
                next_base += -(-code.count // REGION_ALIGN) * REGION_ALIGN
            rule = code.validate()
            if rule == 0 and not rank_check(code):
                print(f"{code.name}: H is not of full rank")
                failures += 1
                continue
            cycles = has_four_cycle(code)
            stalls = colorder.timeline_stalls(code, 10)
            status = "valid, full rank" if rule == 0 else f"rule {rule}: {RULE_TEXT[rule]}"
            print(f"{code.name:16s} Z={code.z:3d} n_b={code.nb:3d} m_b={code.mb:2d} "
                  f"entries={code.count:3d} {status} four-cycles={'yes' if cycles else 'no'} "
                  f"stalls/10 iterations={sum(stalls.values())} {dict(sorted(stalls.items()))}",
                  flush=True)
            if rule:
                failures += 1
                continue
            if code.name == "uc1" and (cycles or sum(stalls.values()) >= 1400):
                print("uc1: needs girth 6 and under 1,400 predicted stall cycles per frame")
                failures += 1
                continue
            header = [f"Caroni-LDPC team code {code.name}",
                      "Generated by dv/model/make_codes.py (fixed seed); edit the generator, "
                      "not this file."]
            write_code(code, os.path.join(args.out, code.name + ".code"), header)
    print("PASS" if failures == 0 else f"FAIL: {failures} codes broke a validation rule")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
