#!/usr/bin/env python3
"""Cells and flops of each unit of a netlist"""

import argparse
import collections
import pathlib
import re
import sys

STD_CELL = re.compile(r"^[A-Za-z0-9]+x[0-9p]+[a-z]*_ASAP7")
SEQUENTIAL = ("DFF", "DHL", "DLL", "SDF", "ICG", "ASYNC")
INSTANCE = re.compile(r"^\s*([A-Za-z_][A-Za-z0-9_]*)\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*\($")
CONNECTION = re.compile(r"\.([A-Za-z0-9_\[\]]+)\((.*)\)")
UNIT_PART = r"(?:g_[A-Za-z0-9_]+(?:\[[0-9]+\])?[.])?u_[A-Za-z0-9_]+"
UNIT_CHAIN = re.compile(r"^((?:%s[./])+)" % UNIT_PART)


def fail(message):
    print(f"FAIL unit_cells: {message}")
    sys.exit(1)


# Read the pin directions and the size of every cell and macro
def read_lefs(folders):
    direction = {}
    area = {}
    for folder in folders:
        paths = sorted(pathlib.Path(folder).glob("*.lef"))
        if not paths:
            fail(f"no LEF files in {folder}")
        for path in paths:
            macro = pin = None
            for line in path.read_text(errors="replace").splitlines():
                words = line.split()
                if not words:
                    continue
                if words[0] == "MACRO":
                    macro = words[1]
                elif words[0] == "SIZE" and macro and len(words) >= 4:
                    area[macro] = float(words[1]) * float(words[3])
                elif words[0] == "PIN" and macro:
                    pin = words[1]
                elif words[0] == "DIRECTION" and macro and pin:
                    direction[(macro, pin)] = words[1].rstrip(";")
                    direction[(macro, re.sub(r"\[[0-9]+\]$", "", pin))] = words[1].rstrip(";")
    return direction, area


# Name the unit of an instance by its leading chain of u_ instances
def unit_of(name):
    match = UNIT_CHAIN.match(name.lstrip("\\"))
    if not match:
        return "top level"
    return re.sub(r"\[[0-9]+\]", "[*]", match.group(1).rstrip("./"))


# Read every cell instance with its output and input nets
def read_netlist(path, direction):
    cells = []
    top_outputs = set()
    current = None
    with open(path) as stream:
        for line in stream:
            if current is None:
                words = line.split()
                if words and words[0] == "output":
                    top_outputs.add(words[-1].rstrip(";"))
                match = INSTANCE.match(line)
                if match and match.group(1) not in ("module", "input", "output", "wire"):
                    current = (match.group(1), match.group(2), [], [])
                continue
            stripped = line.strip()
            if stripped.startswith(");"):
                cells.append(current)
                current = None
                continue
            match = CONNECTION.search(stripped)
            if match:
                pin, net = match.group(1), match.group(2).strip()
                bus = re.sub(r"\[[0-9]+\]$", "", pin)
                kind = direction.get((current[0], pin), direction.get((current[0], bus)))
                if kind is None:
                    fail(f"no direction for pin {pin} of {current[0]}")
                nets = [part.strip() for part in net.strip("{}").split(",")]
                (current[2] if kind == "OUTPUT" else current[3]).extend(nets)
    return cells, top_outputs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist", help="flat netlist written by synthesis (1_2_yosys.v)")
    parser.add_argument("lefs", nargs="+", help="folders of the LEF files of every cell and block")
    parser.add_argument("--cells", type=int, help="cell count of the synthesis report, checked")
    args = parser.parse_args()

    print("unit_cells: reading pin directions", file=sys.stderr)
    direction, area = read_lefs(args.lefs)
    print(f"unit_cells: reading {args.netlist}", file=sys.stderr)
    cells, top_outputs = read_netlist(args.netlist, direction)
    if not cells:
        fail(f"no cells in {args.netlist}")
    if args.cells is not None and args.cells != len(cells):
        fail(f"{len(cells)} cells read, the report gives {args.cells}")

    loads = collections.defaultdict(list)
    for index, cell in enumerate(cells):
        for net in cell[3]:
            loads[net].append(index)

    # Flops, macros and blocks belong to the unit of their instance name
    owner = [None] * len(cells)
    kind = ["logic"] * len(cells)
    for index, (cell_type, name, _, _) in enumerate(cells):
        if not STD_CELL.match(cell_type):
            kind[index] = "macro" if cell_type.startswith("fake") else "block"
            owner[index] = unit_of(name)
        elif cell_type.startswith(SEQUENTIAL):
            kind[index] = "flop"
            owner[index] = unit_of(name)

    # Give each logic cell to the unit of most of its loads, loads first
    print(f"unit_cells: dividing {len(cells)} cells", file=sys.stderr)
    for start in range(len(cells)):
        stack = [(start, False)]
        while stack:
            index, ready = stack.pop()
            if owner[index] is not None:
                continue
            sinks = [j for net in cells[index][2] for j in loads.get(net, [])]
            if not ready:
                stack.append((index, True))
                stack.extend((j, False) for j in sinks if owner[j] is None)
                continue
            votes = collections.Counter(owner[j] for j in sinks)
            for net in cells[index][2]:
                if re.sub(r"\[[0-9]+\]$", "", net.lstrip("\\").strip()) in top_outputs:
                    votes["top level"] += 1
            owner[index] = votes.most_common(1)[0][0] if votes else "top level"

    # Add the area of the cells and macros of each unit, blocks left out
    unit_area = collections.Counter()
    for index, (cell_type, _, _, _) in enumerate(cells):
        if kind[index] == "block":
            continue
        if cell_type not in area:
            fail(f"no size for cell {cell_type}")
        unit_area[owner[index]] += area[cell_type]

    # Write one line a unit, largest first
    totals = collections.Counter(owner)
    counts = collections.Counter(zip(owner, kind))
    print(f"{'unit':48s} {'cells':>9s} {'area_um2':>10s} {'flops':>8s} {'macros':>7s} {'blocks':>7s}")
    for unit, total in totals.most_common():
        print(f"{unit:48s} {total:9d} {unit_area[unit]:10.1f} {counts[(unit, 'flop')]:8d} "
              f"{counts[(unit, 'macro')]:7d} {counts[(unit, 'block')]:7d}")
    print(f"{'total':48s} {len(cells):9d} {sum(unit_area.values()):10.1f} {kind.count('flop'):8d} "
          f"{kind.count('macro'):7d} {kind.count('block'):7d}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
