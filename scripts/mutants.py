#!/usr/bin/env python3
"""Draw mutant lines once and write the mutant table."""

import argparse
import pathlib
import re
import subprocess
import sys
from collections import Counter

# Fixed operator list, tried in this order from a line-dependent start
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" + 1", " - 1"),
    (" - 1", " + 1"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" < ", " <= "),
    (" > ", " >= "),
    (" & ", " | "),
    (" | ", " & "),
    ("!", ""),
    ("~", ""),
]

CONTROL_WORDS = re.compile(r"valid|ready|state|stall|pending|count|busy|start|done|enable|_en\b|full|empty|grant|last|abort|head|tail|pop|push")
SKIP = re.compile(r"^\s*(//|import|localparam|parameter|input|output|logic|typedef|module|endmodule|end|begin|`|assert|assume|cover|for\s*\(|\)|\(|$)")
NEVER = re.compile(r"rst_n|\$")


def candidate_lines(files, ranges=None):
    rows = []
    for path in files:
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if ranges and not any(first <= number <= last for first, last in ranges):
                continue
            if SKIP.match(text) or NEVER.search(text) or "<=" in text.split("//")[0] and "if" not in text and "?" not in text and "==" not in text and "+" not in text:
                continue
            code = text.split("//")[0]
            if any(old in code for old, _ in OPERATORS):
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                rows.append((path, number, text, kind))
    return rows


def mutate(text, number):
    code, sep, comment = text.partition("//")
    start = number % len(OPERATORS)
    for step in range(len(OPERATORS)):
        old, new = OPERATORS[(start + step) % len(OPERATORS)]
        if old in code:
            if old == "!" and "!=" in code.replace("!=", "", 0) and code.count("!") == code.count("!="):
                continue
            if old == "!":
                index = next(i for i, ch in enumerate(code) if ch == "!" and code[i + 1:i + 2] != "=")
                return code[:index] + code[index + 1:] + sep + comment
            return code.replace(old, new, 1) + sep + comment
    return None


def shuffled(items, seed):
    source = pathlib.Path("/tmp/crn_mutant_seed")
    source.write_bytes((seed * 4096).encode())
    text = "\n".join(str(i) for i in range(len(items)))
    out = subprocess.run(["shuf", f"--random-source={source}"], input=text, capture_output=True, text=True, check=True)
    return [items[int(i)] for i in out.stdout.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True, help="unit name written into the table")
    parser.add_argument("--test", required=True, help="test command that must catch the mutants")
    parser.add_argument("--command", default="-", help="targeted test command for CI, - for none")
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", default="caroni")
    parser.add_argument("--lines", help="draw only from these line ranges, e.g. 10-40,90-120")
    parser.add_argument("--first", type=int, default=1, help="lowest row number to use")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    table = pathlib.Path(args.table)
    existing = table.read_text().splitlines() if table.exists() else ["id\tunit\tkind\tfile\tline\told\tnew\ttest\tcommand"]
    # A line is taken by its number or, after edits moved it, by its text. A
    # text that a file repeats is taken only once every copy of it has a row.
    taken = {(row.split("\t")[3], row.split("\t")[4]) for row in existing[1:]}
    named = Counter((row.split("\t")[3], row.split("\t")[5]) for row in existing[1:])
    numbers = [int(row.split("\t")[0][1:]) for row in existing[1:]]
    next_id = max([n for n in numbers if n >= args.first] + [args.first - 1]) + 1

    ranges = None
    if args.lines:
        ranges = [tuple(int(n) for n in part.split("-")) for part in args.lines.split(",")]
    rows = candidate_lines([pathlib.Path(f) for f in args.files], ranges)
    copies = Counter((str(path), line.strip()) for path in map(pathlib.Path, args.files) for line in path.read_text().splitlines())

    # Count the rows that name one text against the copies of it in the file
    def text_taken(path, text):
        key = (str(path), text.strip())
        return named[key] >= copies[key]

    order = shuffled(rows, args.seed + args.unit)
    # An odd row goes to the kind the table holds fewer of
    kinds = [row.split("\t")[2] for row in existing[1:]]
    more_data = kinds.count("data") > kinds.count("control")
    want = {"control": (args.count + more_data) // 2, "data": (args.count + 1 - more_data) // 2}
    added = []
    # Draw each kind's share, then fill a share that its kind cannot meet from the other kind
    for second in (False, True):
        for path, number, text, kind in order:
            if (str(path), str(number)) in taken or text_taken(path, text):
                continue
            if second:
                short = [k for k, left in want.items() if left > 0]
                if not short:
                    break
                want_kind = short[0]
            elif want[kind] == 0:
                continue
            else:
                want_kind = kind
            new = mutate(text, number)
            if new is None or new == text:
                continue
            want[want_kind] -= 1
            taken.add((str(path), str(number)))
            named[(str(path), text.strip())] += 1
            added.append(f"M{next_id:02d}\t{args.unit}\t{kind}\t{path}\t{number}\t{text.strip()}\t{new.strip()}\t{args.test}\t{args.command}")
            next_id += 1
            if not any(want.values()):
                break
        if not any(want.values()):
            break
    table.parent.mkdir(parents=True, exist_ok=True)
    table.write_text("\n".join(existing + added) + "\n")
    print(f"added {len(added)} mutants for {args.unit}")
    return 0 if len(added) == args.count else 1


if __name__ == "__main__":
    sys.exit(main())
