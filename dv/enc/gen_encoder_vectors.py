#!/usr/bin/env python3
# Transmit path vectors from the reference model
"""Write jobs for tb_crn_encoder: codes with their pool entries, payload images and
expected egress beats, all from dv/model/crn_model.

Lines: "code <id> <z> <nb> <mb> <base> <count> <s> <p> <crc> <r> <x> <bad>" then
"e <entry>" per pool entry, where bad is the entry that reads uncorrectable or -1; "job <ring> <code id> <tag in hex> <dest> <status> <error beat> <ecc beat> <payload beats>
<egress beats>" then "m <256-bit beat>" and "b <64-bit beat>" lines. Status 0 is OK,
7 DMA_READ_ERROR (the error beat is answered with SLVERR or DECERR), 14 ECC_ERROR (the
ecc beat is answered as an uncorrectable return buffer word), 5 CODE_INVALID,
6 CODE_ECC_ERROR (the code has an uncorrectable entry). A beat index of -1 is none. A
job with both beats completes DMA_READ_ERROR, in either order.
"""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))

from crn_model.code import read_code  # noqa: E402
from crn_model.encoder import egress_beats  # noqa: E402
from crn_model.transmit import payload_image  # noqa: E402

CASES = os.path.join(HERE, "..", "tests", "cases")
BEAT_BYTES = 32
ST_OK = 0
ST_CODE_INVALID = 5
ST_CODE_ECC_ERROR = 6
ST_DMA_READ_ERROR = 7
ST_ECC_ERROR = 14
# Jobs with a return buffer error and a bus error, on the first and last payload beats
ECC_THEN_BUS = "ecc_then_bus"
BUS_THEN_ECC = "bus_then_ecc"
INVALID_ID = 15

# Codes that fit 64 lanes, and the jobs of each test as (ring, code, status)
CODES = ["z16_mb3", "z20_shift19", "z24_adjacent", "z32_short_crc", "z32_short_all",
         "z32_limits", "z32_punct_max", "z64_crc", "mb32_e640"]
TESTS = {
    "codes": [(4, name, ST_OK) for name in CODES for _ in range(2)],
    "alternate": [(4, "z64_crc" if i % 2 else "mb32_e640", ST_OK) for i in range(8)]
                 + [(4, "z20_shift19", ST_OK), (4, "z64_crc", ST_OK)],
    "b2b": [(4, "z64_crc", ST_OK) for _ in range(10)],
    # One job at a time, five codes, so that only a least recently used choice
    # keeps z16_mb3 for its third job
    "lru": [(4, name, ST_OK) for name in ("z16_mb3", "z20_shift19", "z24_adjacent",
                                          "z32_short_crc", "z16_mb3", "z32_limits",
                                          "z16_mb3")],
    # The use case 1 code needs a testbench built with 256 lanes
    "uc1_alternate": [(4, "uc1" if i % 2 == 0 else "z64_crc", ST_OK) for i in range(8)],
    # Three codes in turn, as the top-level tx_b2b_rotate test, also at 256 lanes
    "uc1_rotate": [(4, ("uc1", "z64_e512", "z16_mb3")[i % 3], ST_OK) for i in range(9)],
    "partial": [(4, name, ST_OK) for name in ("z64_crc", "z20_shift19", "z24_adjacent",
                                              "z64_crc")],
    # Job 2 runs on code 0 after the testbench commits the second code there
    "stale": [(4, "z64_crc", ST_OK), (4, "z64_crc", ST_OK), (4, "z20_shift19", ST_OK)],
    "abort": [(4 if i % 3 else 5, "mb32_e640" if i % 2 else "z64_crc", ST_OK)
              for i in range(12)],
    # Rounds of job A and job B on TX ring 4 and job C on TX ring 5, one per
    # abort point of the testbench's sweep around A's last beat
    "abort_held": [job for _ in range(18) for job in ((4, "z64_crc", ST_OK),
                                                      (4, "mb32_e640", ST_OK),
                                                      (5, "z16_mb3", ST_OK))],
    # Rounds of job A and job B on TX ring 4 and job C on TX ring 5, one per
    # abort point of the testbench's sweep inside A's frame
    "abort_mid": [job for _ in range(13) for job in ((4, "z64_crc", ST_OK),
                                                     (4, "z24_adjacent", ST_OK),
                                                     (5, "z16_mb3", ST_OK))],
    # The same rounds with A on the use case 1 code, whose frames run up to
    # seven beats ahead of the port, so it needs a testbench built with 256 lanes
    "abort_wide": [job for _ in range(13) for job in ((4, "uc1", ST_OK),
                                                      (4, "z24_adjacent", ST_OK),
                                                      (5, "z16_mb3", ST_OK))],
    "errors": [(4, "z64_crc", ST_OK), (4, "mb32_e640", ST_DMA_READ_ERROR),
               (4, "z64_crc", ST_DMA_READ_ERROR), (4, "z32_short_crc", ST_OK),
               (4, None, ST_CODE_INVALID), (4, "mb32_e640", ST_OK),
               (4, "z64_crc", ST_DMA_READ_ERROR), (4, "z16_mb3", ST_OK),
               (4, "z24_adjacent", ST_CODE_ECC_ERROR), (4, "z16_mb3", ST_OK)],
    "ecc": [(4, "z64_crc", ST_OK), (4, "mb32_e640", ST_ECC_ERROR),
            (4, "z64_crc", ST_ECC_ERROR), (4, "z32_short_crc", ST_OK),
            (4, "mb32_e640", ECC_THEN_BUS), (4, "z16_mb3", ST_OK),
            (4, "mb32_e640", BUS_THEN_ECC), (4, "z64_crc", ST_ECC_ERROR),
            (4, "z16_mb3", ST_OK)],
}

# Puncturing that ends inside a block column, per test and code
PUNCTURE = {"partial": {"z64_crc": 40, "z20_shift19": 7, "z24_adjacent": 13,
                        "z32_short_crc": 40}}

# Codes of Z = 32 with CRC that stand in for the Z = 64 code below 64 lanes
NARROW = {"z64_crc": "z32_short_crc", "z64_e512": "z32_short_crc"}

# Stand-ins per test where the frame must stay long, as an abort inside it needs
NARROW_LONG = {"abort_mid": {"z64_crc": "mb32_e640"}}


def fitted(name, lanes, test=None):
    """The code to run in place of name on a testbench built with lanes."""
    if name is None or lanes is None or read_code(os.path.join(CASES, name + ".code")).z <= lanes:
        return name
    stand_in = NARROW_LONG.get(test, {}).get(name, NARROW.get(name))
    if stand_in is None:
        raise SystemExit(f"code {name} does not fit {lanes} lanes and has no stand-in")
    return stand_in


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--test", required=True, choices=sorted(TESTS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lanes", type=int, help="width of the testbench, every code as listed when not given")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    jobs = [(ring, fitted(name, args.lanes, args.test), status) for ring, name, status in TESTS[args.test]]

    lines = []
    codes = {}
    base = 0
    for _, name, status in jobs:
        if name is None or name in codes:
            continue
        code = read_code(os.path.join(CASES, name + ".code"))
        code.base = base
        code.p = PUNCTURE.get(args.test, {}).get(name, code.p)
        base += -(-code.count // 8) * 8
        codes[name] = (len(codes), code)
        r, x = code.dual_diagonal()
        lines.append(f"code {codes[name][0]} {code.z} {code.nb} {code.mb} {code.base} "
                     f"{code.count} {code.s} {code.p} {int(code.crc)} {r} {x} "
                     f"{code.count // 2 if status == ST_CODE_ECC_ERROR else -1}")
        lines.extend(f"e {word:07x}" for word in code.words())

    for ring, name, status in jobs:
        tag = int(rng.integers(0, 1 << 32))
        dest = int(rng.integers(0, 4)) + (4 if ring == 5 else 0)
        if name is None:
            lines.append(f"job {ring} {INVALID_ID} {tag:08x} {dest} {status} -1 -1 0 0")
            continue
        code_id, code = codes[name]
        if status == ST_CODE_ECC_ERROR:
            lines.append(f"job {ring} {code_id} {tag:08x} {dest} {status} -1 -1 0 0")
            continue
        payload = rng.integers(0, 2, code.payload_bits, dtype=np.uint8)
        image = payload_image(code, payload, rng)
        beats = egress_beats(code, payload)
        mem_beats = -(-code.payload_bits // 256)
        error_beat = int(rng.integers(0, mem_beats)) if status == ST_DMA_READ_ERROR else -1
        ecc_beat = int(rng.integers(0, mem_beats)) if status == ST_ECC_ERROR else -1
        if status in (ECC_THEN_BUS, BUS_THEN_ECC):
            if mem_beats < 2:
                raise SystemExit(f"code {name} has one payload beat, too few for two errors")
            first, last = 0, mem_beats - 1
            ecc_beat, error_beat = (first, last) if status == ECC_THEN_BUS else (last, first)
            status = ST_DMA_READ_ERROR
        lines.append(f"job {ring} {code_id} {tag:08x} {dest} {status} {error_beat} {ecc_beat} "
                     f"{mem_beats} {len(beats)}")
        for index in range(mem_beats):
            chunk = image[index * BEAT_BYTES:(index + 1) * BEAT_BYTES]
            lines.append(f"m {int.from_bytes(chunk, 'little'):064x}")
        lines.extend(f"b {beat:016x}" for beat in beats)

    with open(args.out, "w") as out:
        out.write("\n".join(lines) + "\nend\n")
    print(f"{args.test}: {len(jobs)} jobs, {len(codes)} codes")
    return 0


if __name__ == "__main__":
    sys.exit(main())
