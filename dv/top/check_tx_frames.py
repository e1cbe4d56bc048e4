#!/usr/bin/env python3
# Egress frame check against H and CRC-32

"""Checks every complete egress frame that the testbench recorded.

    python3 dv/top/check_tx_frames.py VECTOR_FILE RESULT_FILE

The vector file gives the codes, and the result file one record per frame
(job, code record, cut flag and its TDATA beats). Each complete frame must
agree with some codeword of H over GF(2), checked with galois, and carry the
zlib CRC-32 of its payload when the code has a CRC that is transmitted.
"""

import os
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from crn_model.code import Code, split_word  # noqa: E402
from crn_model.transmit import galois_check  # noqa: E402


def read_codes(path):
    codes = {}
    with open(path) as handle:
        tokens = iter(handle.read().split())
    for token in tokens:
        if token != "code":
            continue
        record, z, nb, mb, base, count, s, p, crc = (int(next(tokens)) for _ in range(9))
        weight_word = int(next(tokens), 16)
        layers, layer = [], []
        for _ in range(count):
            assert next(tokens) == "e"
            column, shift, end = split_word(int(next(tokens), 16))
            layer.append((column, shift))
            if end:
                layers.append(layer)
                layer = []
        weights = tuple(weight_word >> (2 * t) & 3 for t in range(16))
        codes[record] = Code(name=f"record{record}", z=z, nb=nb, mb=mb, layers=layers, s=s, p=p,
                             crc=bool(crc), weights=weights, base=base)
    return codes


def main():
    if len(sys.argv) != 3:
        print(__doc__)
        return 2
    codes = read_codes(sys.argv[1])
    checked = crc_checked = cut = failed = 0
    with open(sys.argv[2]) as handle:
        lines = [line.split() for line in handle if line.strip()]
    index = 0
    while index < len(lines):
        fields = lines[index]
        if fields[0] != "frame":
            print(f"check_tx_frames: unparsed line {' '.join(fields)}")
            return 1
        job, record, is_cut, count = (int(value) for value in fields[1:5])
        beats = [int(line[1], 16) for line in lines[index + 1:index + 1 + count]]
        index += 1 + count
        if is_cut:
            cut += 1
            continue
        code = codes[record]
        if count != -(-code.e // 64):
            print(f"check_tx_frames: job {job}: {count} beats, expected {-(-code.e // 64)}")
            failed += 1
            continue
        consistent, crc_state = galois_check(code, beats)
        checked += 1
        if crc_state is not None:
            crc_checked += 1
        if not consistent or crc_state is False:
            print(f"check_tx_frames: job {job}: frame is no codeword of H ({consistent}) "
                  f"or its CRC field is wrong ({crc_state})")
            failed += 1
    print(f"check_tx_frames: {checked} frames checked against H, {crc_checked} CRC fields "
          f"checked, {cut} cut frames skipped, {failed} failed", flush=True)
    return 1 if failed or checked == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
