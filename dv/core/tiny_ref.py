#!/usr/bin/env python3
"""Independent decoder for the core vectors.

Decodes every case of a vector folder from its code.hex and frame.hex alone,
following the decoding rule of the interface specification, and compares the
per-iteration decisions and counts with the vector files written by the
reference model. It shares no code with the model.
"""
import argparse
import os
import sys

import numpy as np

LANES = 256


def read_hex(path):
    with open(path) as handle:
        return [int(line, 16) for line in handle if line.strip()]


def sgn(values):
    return np.sign(values).astype(np.int64)


def lanes_of(word, count):
    return np.array([(word >> lane) & 1 for lane in range(count)], dtype=np.int64)


def decode(code, frame, max_iter, early_term):
    """Return per-iteration (decision bits, unsatisfied, changed) lists."""
    z, n_b = code[0], code[1]
    count = code[3]
    weights = code[7]
    entries = [(word & 0x7F, (word >> 7) & 0xFF, (word >> 15) & 1) for word in code[8:8 + count]]
    layers = []
    current = []
    for entry in entries:
        current.append(entry)
        if entry[2]:
            layers.append(current)
            current = []

    hard = np.zeros((n_b, z), dtype=np.int64)
    erased = np.zeros((n_b, z), dtype=bool)
    for column in range(n_b):
        hard[column] = lanes_of(frame[column] & ((1 << LANES) - 1), z)
        erased[column] = lanes_of(frame[column] >> LANES, z).astype(bool)
    channel = np.where(erased, 0, 1 - 2 * hard)

    accum = np.zeros((n_b, z), dtype=np.int64)
    bits = hard.copy()
    c2v = {}
    history = []
    lane = np.arange(z)
    for iteration in range(max_iter):
        weight = (weights >> (2 * min(iteration, 15))) & 3
        unsatisfied = 0
        changed = 0
        for layer_index, layer in enumerate(layers):
            gathered = []
            for column, shift, _ in layer:
                index = (lane + shift) % z
                old = c2v.get((layer_index, column), np.zeros(z, dtype=np.int64))
                extrinsic = accum[column, index] - old
                v2c = sgn(weight * channel[column, index] + extrinsic)
                undecided = erased[column, index] & (accum[column, index] == 0)
                read = np.where(undecided, 0, 1 - 2 * bits[column, index])
                gathered.append((column, index, extrinsic, v2c, read))
            zeros = sum((item[3] == 0).astype(np.int64) for item in gathered)
            product = np.ones(z, dtype=np.int64)
            parity = np.zeros(z, dtype=np.int64)
            doubt = np.zeros(z, dtype=bool)
            for column, index, extrinsic, v2c, read in gathered:
                product *= np.where(v2c == 0, 1, v2c)
                parity ^= bits[column, index]
                doubt |= read == 0
            unsatisfied += int(np.count_nonzero(doubt | (parity != 0)))
            for column, index, extrinsic, v2c, read in gathered:
                others_zero = zeros - (v2c == 0)
                new = np.where(others_zero > 0, 0, np.where(v2c == 0, product, product * v2c))
                c2v[(layer_index, column)] = new
                total = extrinsic + new
                ternary = sgn(weight * channel[column, index] + total)
                ternary = np.where(ternary == 0, channel[column, index], ternary)
                accum[column, index] = total
                bits[column, index] = np.where(ternary == 0, hard[column, index],
                                               (ternary < 0).astype(np.int64))
                changed += int(np.count_nonzero(ternary != read))
        history.append((bits.copy(), unsatisfied, changed))
        if early_term and unsatisfied == 0 and changed == 0:
            break
    return history


def check_case(folder):
    code = read_hex(os.path.join(folder, "code.hex"))
    frame = read_hex(os.path.join(folder, "frame.hex"))
    expect = read_hex(os.path.join(folder, "expect.hex"))
    result = read_hex(os.path.join(folder, "result.hex"))
    n_b = code[1]
    history = decode(code, frame, result[0], result[1])
    problems = []
    if len(history) != result[2]:
        problems.append(f"{len(history)} iterations, vectors say {result[2]}")
    for iteration, (bits, unsatisfied, changed) in enumerate(history[:result[2]]):
        for column in range(n_b):
            word = int("".join(str(int(b)) for b in bits[column][::-1]), 2)
            if word != expect[iteration * n_b + column]:
                problems.append(f"iteration {iteration} column {column} decisions differ")
                break
        if unsatisfied != result[6 + 2 * iteration]:
            problems.append(f"iteration {iteration} unsatisfied {unsatisfied}, "
                            f"vectors say {result[6 + 2 * iteration]}")
        if changed != result[7 + 2 * iteration]:
            problems.append(f"iteration {iteration} changed {changed}, "
                            f"vectors say {result[7 + 2 * iteration]}")
    last = history[-1]
    converged = int(last[1] == 0 and last[2] == 0)
    if converged != result[3] or last[1] != result[4]:
        problems.append("converged or final unsatisfied count differs")
    return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("vectors", help="vector folder with cases.txt")
    parser.add_argument("--only", help="check one case")
    args = parser.parse_args()
    cases_file = os.path.join(args.vectors, "cases.txt")
    if not os.path.exists(cases_file):
        print(f"FAIL tiny_ref: {cases_file} not found")
        print("0 passed, 1 failed")
        return 1
    with open(cases_file) as handle:
        cases = [line.strip() for line in handle if line.strip()]
    if args.only:
        cases = [args.only]
    passed = failed = 0
    for name in cases:
        problems = check_case(os.path.join(args.vectors, name))
        if problems:
            print(f"FAIL tiny_ref {name}: {problems[0]}")
            failed += 1
        else:
            print(f"PASS tiny_ref {name}")
            passed += 1
        sys.stdout.flush()
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
