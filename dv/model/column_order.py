#!/usr/bin/env python3
# Column-order tool

"""Orders each layer's entries for the check pipeline and reports predicted stalls.

    python3 dv/model/column_order.py CODE [--write OUT] [--iterations 10] [--keep]
"""

import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

from crn_model import colorder  # noqa: E402
from crn_model.code import read_code, write_code  # noqa: E402


def report(label, code, iterations, t):
    static = colorder.static_stalls(code, t)
    frame = colorder.timeline_stalls(code, iterations, t)
    print(f"{label}: static estimate per iteration {sum(static.values())} cycles "
          f"{dict(sorted(static.items()))}")
    print(f"{label}: frame of {iterations} iterations {sum(frame.values())} cycles "
          f"by layer distance {dict(sorted(frame.items()))}")
    return sum(frame.values())


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("code", help="code file")
    parser.add_argument("--write", help="write the reordered code here")
    parser.add_argument("--iterations", type=int, default=10)
    parser.add_argument("--pipe", type=int, default=colorder.PIPE_T, help="pipeline T in cycles")
    parser.add_argument("--keep", action="store_true", help="report the stored order only")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    code = read_code(args.code)
    print(f"{code.name}: {code.count} entries in {code.mb} layers", flush=True)
    before = report("stored order", code, args.iterations, args.pipe)
    if args.keep:
        return 0

    # Reorder and compare
    code.layers = colorder.order_layers(code, t=args.pipe, seed=args.seed)
    after = report("new order", code, args.iterations, args.pipe)
    rule = code.validate()
    if rule:
        print(f"FAIL: reordered code breaks rule {rule}")
        return 1
    if args.write:
        write_code(code, args.write, [f"Code {code.name}, column order by "
                                      "dv/model/column_order.py"])
        print(f"written {args.write}")
    print(f"PASS: stalls per frame {before} -> {after}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
