#!/usr/bin/env python3
"""Write the C register header from the register table below.

With --check, compare the table with the offsets in rtl/crn_pkg.sv and the
committed header with a fresh copy, and fail on any difference.
"""

import argparse
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
HEADER = ROOT / "sw" / "crn_regs.h"
PACKAGE = ROOT / "rtl" / "crn_pkg.sv"

# Global registers: name, offset, access, reset, fields (name, msb, lsb)
GLOBAL_REGS = [
    ("ID", 0x0000, "RO", 0x43524E4C, []),
    ("VERSION", 0x0004, "RO", 0x00010000, []),
    ("CAPABILITY", 0x0008, "RO", None,
     [("CORES", 2, 0), ("LANES", 12, 4), ("ENCODER", 16, 16), ("ARQ", 17, 17), ("STATS", 18, 18)]),
    ("IRQ_STATUS", 0x0010, "W1C", 0,
     [("RING_DONE", 7, 0), ("RING_ERROR", 15, 8), ("FAULT", 16, 16), ("DROP", 17, 17),
      ("CORE_LEFT", 18, 18), ("CODE_DONE", 19, 19)]),
    ("IRQ_ENABLE", 0x0014, "RW", 0, []),
    ("CORE_STATUS", 0x0020, "RO", None, [("IN_SERVICE", 3, 0), ("BUSY", 11, 8)]),
    ("CORE_CMD", 0x0024, "WO", None, [("RETURN", 3, 0), ("REMOVE", 11, 8)]),
    ("FAULT_LIMIT", 0x0028, "RW", 4, [("LIMIT", 7, 0)]),
    ("WATCHDOG", 0x002C, "RW", 0x40000, [("CYCLES", 23, 0)]),
    ("CORE_FAULTS", 0x0030, "RO", 0, []),
    ("LOG_STATUS", 0x0040, "RO", 0, [("COUNT", 4, 0), ("OVERFLOW", 8, 8)]),
    ("LOG_DATA0", 0x0044, "RO", 0, [("STAMP_LO", 31, 0)]),
    ("LOG_DATA1", 0x0048, "RO", 0,
     [("KIND", 3, 0), ("SOURCE", 6, 4), ("CORE", 9, 8), ("RING", 14, 12), ("DESC_INDEX", 31, 16)]),
    ("LOG_DATA2", 0x004C, "RO", 0, [("ADDR", 15, 0), ("STAMP_HI", 31, 16)]),
    ("LOG_DATA3", 0x0050, "RO", 0, []),
    ("LOG_POP", 0x0054, "WO", None, [("POP", 0, 0), ("CLEAR_OVERFLOW", 1, 1)]),
    ("STATS_SNAP", 0x0060, "WO", None, [("SNAP", 0, 0)]),
    ("STATS_SEL", 0x0064, "RW", 0, [("COUNTER", 3, 0), ("UNIT", 7, 4)]),
    ("STATS_LO", 0x0068, "RO", 0, []),
    ("STATS_HI", 0x006C, "RO", 0, [("VALUE", 15, 0)]),
    ("CODE_SEL", 0x0080, "RW", 0, [("CODE", 3, 0)]),
    ("CODE_GEOM", 0x0084, "RW", 0, [("Z", 8, 0), ("NB", 23, 16), ("MB", 29, 24)]),
    ("CODE_REGION", 0x0088, "RW", 0, [("BASE", 13, 0), ("COUNT", 25, 16)]),
    ("CODE_SHORTEN", 0x008C, "RW", 0, [("S", 15, 0)]),
    ("CODE_PUNCTURE", 0x0090, "RW", 0, [("P", 15, 0)]),
    ("CODE_FLAGS", 0x0094, "RW", 0, [("CRC", 0, 0)]),
    ("CODE_WEIGHTS", 0x0098, "RW", 0, []),
    ("CODE_COMMIT", 0x009C, "WO", None, [("COMMIT", 0, 0), ("INVALIDATE", 1, 1)]),
    ("CODE_STATUS", 0x00A0, "RO", 0, [("BUSY", 0, 0), ("RESULT", 7, 4), ("ENTRY", 25, 16)]),
    ("CODE_VALID", 0x00A4, "RO", 0, [("VALID", 15, 0)]),
    ("CODE_INFO", 0x00A8, "RO", 0,
     [("GENERATION", 7, 0), ("JOBS_CURRENT", 15, 8), ("JOBS_PREVIOUS", 23, 16)]),
    ("POOL_ADDR", 0x00C0, "RW", 0, [("ENTRY", 13, 0), ("INCREMENT", 31, 31)]),
    ("POOL_DATA", 0x00C4, "RW", 0, [("DATA", 25, 0)]),
    ("POOL_STATUS", 0x00C8, "RO", 0,
     [("CORRECTED", 15, 0), ("LAST_CORRECTED", 16, 16), ("LAST_UNCORRECTABLE", 17, 17)]),
]

RING_BASE = 0x1000
RING_STRIDE = 0x40

# Ring registers, offsets within the ring block
RING_REGS = [
    ("DESC_BASE_LO", 0x00, "RW", 0, [("ADDR", 31, 5)]),
    ("DESC_BASE_HI", 0x04, "RW", 0, [("ADDR", 15, 0)]),
    ("CONFIG", 0x08, "RW", 0, [("TYPE", 1, 0), ("RING_LOG2", 11, 8), ("CQ_LOG2", 19, 16)]),
    ("CONTROL", 0x0C, "RW", 0, [("ENABLE", 0, 0), ("ABORT", 1, 1)]),
    ("PRODUCER", 0x10, "RW", 0, [("INDEX", 15, 0)]),
    ("CONSUMER", 0x14, "RW", 0, [("INDEX", 15, 0)]),
    ("CQ_BASE_LO", 0x18, "RW", 0, [("ADDR", 31, 5)]),
    ("CQ_BASE_HI", 0x1C, "RW", 0, [("ADDR", 15, 0)]),
    ("CQ_HEAD", 0x20, "RW", 0, [("INDEX", 15, 0)]),
    ("CQ_TAIL", 0x24, "RW", 0, [("INDEX", 15, 0)]),
    ("STATUS", 0x28, "RO", 0, [("STATE", 2, 0), ("DMA_ERROR", 4, 4), ("IN_FLIGHT", 13, 8)]),
    ("COALESCE", 0x2C, "RW", 0, [("COUNT", 7, 0), ("TIMER", 31, 8)]),
    ("DROPS", 0x30, "RO", 0, []),
]

# Named values
ENUMS = [
    ("RING_TYPE", [("RX_LINE", 0), ("RX_MEM", 1), ("TX", 2)]),
    ("RING_STATE", [("DISABLED", 0), ("RUNNING", 1), ("STOPPING", 2), ("STOPPED", 3), ("ERROR", 4)]),
    ("STATUS", [("OK", 0), ("DECODE_FAIL", 1), ("CRC_ERROR", 2), ("LENGTH_ERROR", 3),
                ("BAD_DESCRIPTOR", 4), ("CODE_INVALID", 5), ("CODE_ECC_ERROR", 6),
                ("DMA_READ_ERROR", 7), ("DMA_WRITE_ERROR", 8), ("REPEAT_FAULT", 9),
                ("NO_CORE", 10), ("ABORTED", 11), ("UNSUPPORTED", 12), ("CORE_FAULT", 13),
                ("ECC_ERROR", 14)]),
    ("CHECK", [("OK", 0), ("Z", 1), ("SHAPE", 2), ("COUNT", 3), ("ENTRY", 4), ("DUPLICATE", 5),
               ("ROW_DEG", 6), ("COL_DEG", 7), ("PARITY", 8), ("LENGTHS", 9), ("REGION", 10),
               ("BUSY", 11), ("ECC", 12)]),
]

SIZES = [("NUM_RINGS", 8), ("DESC_BYTES", 32), ("CPL_BYTES", 32), ("RING_LOG2_MAX", 12)]


def field_lines(prefix, fields):
    lines = []
    for name, msb, lsb in fields:
        width = msb - lsb + 1
        mask = ((1 << width) - 1) << lsb
        lines.append(f"#define {prefix}_{name}_SHIFT {lsb}u")
        lines.append(f"#define {prefix}_{name}_MASK 0x{mask:08X}u")
    return lines


def render():
    out = [
        "/* Caroni-LDPC register map */",
        "/* Generated by scripts/gen_regs.py from its register table, do not edit. */",
        "",
        "#ifndef CRN_REGS_H",
        "#define CRN_REGS_H",
        "",
    ]
    for name, value in SIZES:
        out.append(f"#define CRN_{name} {value}u")
    out.append("")
    for name, offset, access, reset, fields in GLOBAL_REGS:
        out.append(f"/* {name}, {access} */")
        out.append(f"#define CRN_{name} 0x{offset:04X}u")
        if reset is not None:
            out.append(f"#define CRN_{name}_RESET 0x{reset:08X}u")
        out.extend(field_lines(f"CRN_{name}", fields))
        out.append("")
    out.append("/* Ring register blocks */")
    out.append(f"#define CRN_RING_BASE 0x{RING_BASE:04X}u")
    out.append(f"#define CRN_RING_STRIDE 0x{RING_STRIDE:02X}u")
    out.append("#define CRN_RING_REG(ring, offset) "
               "(CRN_RING_BASE + (ring) * CRN_RING_STRIDE + (offset))")
    out.append("")
    for name, offset, access, reset, fields in RING_REGS:
        out.append(f"/* ring {name}, {access} */")
        out.append(f"#define CRN_RING_{name} 0x{offset:02X}u")
        out.extend(field_lines(f"CRN_RING_{name}", fields))
        out.append("")
    for group, values in ENUMS:
        for name, value in values:
            out.append(f"#define CRN_{group}_{name} {value}u")
        out.append("")
    out.append("#endif")
    return "\n".join(out) + "\n"


def package_offsets():
    text = PACKAGE.read_text()
    offsets = {}
    for match in re.finditer(r"localparam logic \[\d+:0\] (REG|RING)_(\w+)\s*=\s*\d+'h([0-9A-Fa-f_]+);",
                             text):
        offsets[f"{match.group(1)}_{match.group(2)}"] = int(match.group(3).replace("_", ""), 16)
    return offsets


def check():
    errors = 0
    offsets = package_offsets()
    expected = {f"REG_{name}": offset for name, offset, *_ in GLOBAL_REGS}
    expected["REG_RING_BASE"] = RING_BASE
    expected["REG_RING_STRIDE"] = RING_STRIDE
    expected.update({f"RING_{name}": offset for name, offset, *_ in RING_REGS})
    for key, value in expected.items():
        if offsets.get(key) != value:
            print(f"mismatch: {key} is {offsets.get(key)} in the package, {value:#x} in the table")
            errors += 1
    for key in offsets:
        if key not in expected:
            print(f"mismatch: {key} in the package is missing from the table")
            errors += 1
    print(f"checked {len(expected)} offsets against the package")
    if not HEADER.exists() or HEADER.read_text() != render():
        print(f"{HEADER.relative_to(ROOT)} is not up to date, run scripts/gen_regs.py")
        errors += 1
    else:
        print(f"{HEADER.relative_to(ROOT)} is up to date")
    if errors:
        print("FAIL gen_regs")
        print("0 passed, 1 failed")
        return 1
    print("PASS gen_regs")
    print("1 passed, 0 failed")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", action="store_true", help="compare instead of writing")
    args = parser.parse_args()
    if args.check:
        return check()
    HEADER.parent.mkdir(parents=True, exist_ok=True)
    HEADER.write_text(render())
    print(f"wrote {HEADER.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
