#!/usr/bin/env python3
# Decoder-core vector generator

"""Writes one folder of decoder-core vectors per case, and cases.txt.

    python3 dv/model/gen_core_vectors.py --out build/vectors [--only NAME] [--check]

With --check every written case is read back, its line formats and counts are
checked, and it is decoded again from the files alone.
"""

import argparse
import dataclasses
import os
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

from crn_model.code import Code, read_code  # noqa: E402
from crn_model.decoder import decode  # noqa: E402
from crn_model.vectors import LANES, lanes_to_int, make_frame, write_case  # noqa: E402

CODE_DIR = os.path.join(HERE, "..", "tests", "cases")
DR7_WEIGHTS = (0, 2, 1, 3, 0, 1, 2, 3, 1, 0, 2, 1, 3, 2, 0, 1)


@dataclasses.dataclass
class Case:
    name: str
    code: str
    seed: int
    flip: float
    erase: float
    max_iter: int
    et_en: bool
    weights: tuple = None
    all_erased: bool = False


def case_list():
    cases = []
    small = ["z16_mb3", "z20_shift19", "mb32_e640", "z24_adjacent", "z32_short_crc",
             "z32_short_all", "z32_limits", "z32_punct_max", "z64_crc"]
    seed = 100
    for code in small:
        for et_en, suffix in ((True, "et"), (False, "fixed")):
            for index, (flip, erase) in enumerate(((0.005, 0.01), (0.02, 0.03))):
                seed += 1
                cases.append(Case(f"{code}_{suffix}{index}", code, seed, flip, erase,
                                  20 if et_en else 8, et_en))

    # Weight table that changes every iteration
    cases.append(Case("z64_dr7_et", "z64_crc", 201, 0.005, 0.01, 20, True, DR7_WEIGHTS))
    cases.append(Case("z64_dr7_fixed", "z64_crc", 202, 0.03, 0.02, 16, False, DR7_WEIGHTS))
    cases.append(Case("z16_dr7_fixed", "z16_mb3", 203, 0.03, 0.03, 18, False, DR7_WEIGHTS))

    # Erasure corners and failures
    cases.append(Case("z16_all_erased", "z16_mb3", 211, 0.0, 1.0, 6, True, all_erased=True))
    cases.append(Case("z64_all_erased", "z64_crc", 212, 0.0, 1.0, 4, False, all_erased=True))
    cases.append(Case("z24_mostly_erased", "z24_adjacent", 213, 0.01, 0.9, 12, True))
    cases.append(Case("z64_mostly_erased", "z64_crc", 214, 0.0, 0.6, 20, True))
    cases.append(Case("z32_half_erased", "z32_short_crc", 217, 0.0, 0.5, 20, True))
    cases.append(Case("z16_third_erased", "z16_mb3", 218, 0.0, 0.3, 20, True))
    cases.append(Case("z64_no_converge", "z64_crc", 215, 0.12, 0.05, 12, True))
    cases.append(Case("mb32_no_converge", "mb32_e640", 216, 0.1, 0.0, 6, True))

    # Iteration count corners
    cases.append(Case("z16_clean", "z16_mb3", 221, 0.0, 0.0, 10, True))
    cases.append(Case("z20_one_iteration", "z20_shift19", 222, 0.03, 0.0, 1, False))
    cases.append(Case("z16_max255", "z16_mb3", 223, 0.08, 0.05, 255, False))

    # Use case 1 code
    for index in range(3):
        cases.append(Case(f"uc1_fixed10_{index}", "uc1", 300 + index, 0.004, 0.01, 10, False))
    cases.append(Case("uc1_et", "uc1", 310, 0.004, 0.01, 10, True))
    cases.append(Case("uc1_fail", "uc1", 311, 0.02, 0.02, 10, False))
    return cases


def read_lines(path, digits):
    with open(path) as handle:
        lines = [line.rstrip("\n") for line in handle]
    for line in lines:
        if len(line) != digits or any(ch not in "0123456789abcdef" for ch in line):
            raise ValueError(f"{path}: bad line {line[:20]!r}")
    return [int(line, 16) for line in lines]


def check_case(directory):
    """Read one case back and decode it again from the files; return an error or None."""
    try:
        words = read_lines(os.path.join(directory, "code.hex"), 8)
        z, nb, mb, count, s, p, flags, weight_word = words[:8]
        entries = words[8:]
        if len(entries) != count:
            return "entry count"
        layers, layer = [], []
        for word in entries:
            layer.append((word & 0x7F, (word >> 7) & 0xFF))
            if word >> 15 & 1:
                layers.append(layer)
                layer = []
        weights = tuple((weight_word >> (2 * t)) & 3 for t in range(16))
        code = Code("check", z, nb, mb, layers, s=s, p=p, crc=bool(flags & 1), weights=weights)
        if code.validate():
            return f"code breaks rule {code.validate()}"

        # Channel columns
        frame = read_lines(os.path.join(directory, "frame.hex"), 128)
        if len(frame) != nb:
            return "frame line count"
        mask = (1 << LANES) - 1
        hard = [[(line >> lane) & 1 for lane in range(z)] for line in frame]
        erase = [[(line >> (LANES + lane)) & 1 for lane in range(z)] for line in frame]
        if any((line & mask) >> z or (line >> LANES) >> z for line in frame):
            return "lanes at or above Z not zero"

        # Decode again and compare every iteration
        summary = read_lines(os.path.join(directory, "result.hex"), 8)
        expect = read_lines(os.path.join(directory, "expect.hex"), 64)
        max_iter, et_en, iterations = summary[:3]
        result = decode(code, hard, erase, max_iter, et_en)
        if iterations != result.iterations or len(summary) != 6 + 2 * iterations:
            return "iteration count"
        if len(expect) != nb * iterations:
            return "expect line count"
        for t in range(iterations):
            for column in range(nb):
                if expect[t * nb + column] != lanes_to_int(result.decisions[t][column]):
                    return f"decisions differ at iteration {t} column {column}"
            if summary[6 + 2 * t:8 + 2 * t] != [result.unsatisfied[t], result.changed[t]]:
                return f"counts differ at iteration {t}"
        if summary[3:6] != [int(result.converged), result.last_unsatisfied, count * iterations]:
            return "summary words"
    except (OSError, ValueError) as error:
        return str(error)
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default=os.path.join("build", "vectors"))
    parser.add_argument("--only", help="write only the named case")
    parser.add_argument("--check", action="store_true", help="read every case back and check it")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    codes = {}
    names = []
    start = time.time()
    for case in case_list():
        if args.only and case.name != args.only:
            continue
        if case.code not in codes:
            codes[case.code] = read_code(os.path.join(CODE_DIR, case.code + ".code"))
        code = codes[case.code]
        if case.weights:
            code = dataclasses.replace(code, weights=case.weights)

        # Build the frame and decode it
        rng = np.random.default_rng(case.seed)
        hard, erase, _ = make_frame(code, rng, case.flip, case.erase)
        if case.all_erased:
            erase[:] = 1
        result = write_case(os.path.join(args.out, case.name), code, hard, erase, case.max_iter,
                            case.et_en)
        names.append(case.name)
        print(f"{case.name:22s} code={case.code:14s} T={result.iterations:3d} "
              f"converged={int(result.converged)} unsatisfied={result.last_unsatisfied}",
              flush=True)

    with open(os.path.join(args.out, "cases.txt"), "w") as handle:
        handle.writelines(name + "\n" for name in names)
    if not names:
        print("FAIL: no case written")
        return 1
    if args.check:
        errors = 0
        for name in names:
            error = check_case(os.path.join(args.out, name))
            print(f"{'FAIL' if error else 'PASS'} read back {name} {error or ''}", flush=True)
            errors += bool(error)
        print(f"{len(names) - errors} passed, {errors} failed")
        if errors:
            return 1
    print(f"PASS: {len(names)} cases written to {args.out} in {time.time() - start:.1f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
