#!/usr/bin/env python3
"""Schemata generator proof."""

import argparse
import collections
import concurrent.futures
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
GENERATOR = ROOT / "scripts" / "mutant_schemata.py"


def read_table(path):
    rows = {}
    for text in path.read_text().splitlines()[1:]:
        fields = text.split("\t")
        if len(fields) >= 9:
            rows[fields[0]] = fields
    return rows


def generate(folder, ids, fixed=None, table=None):
    """Copy the rows' files into folder and write the schemata files, return the generator's report."""
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    for name in sorted({table[row][3] for row in ids}):
        (folder / name).parent.mkdir(parents=True, exist_ok=True)
        shutil.copy(ROOT / name, folder / name)
    command = [sys.executable, str(GENERATOR), "--table", str(ROOT / "dv/mutants/mutants.tsv"), "--tree", str(folder)]
    if fixed is not None:
        command += ["--fixed", str(fixed)]
    out = subprocess.run(command + ids, capture_output=True, text=True, check=True).stdout
    return [line.split("\t") for line in out.splitlines()]


def mutate(text, line, old, new):
    """The runner's one-line change, on the text of one file."""
    lines = text.split("\n")
    hits = [i for i, item in enumerate(lines) if item.strip() == old]
    index = min(hits, key=lambda i: (abs(i + 1 - line), i))
    item = lines[index]
    lines[index] = item[: len(item) - len(item.lstrip())] + new
    return "\n".join(lines)


def module_of(text):
    match = re.search(r"^\s*module\s+(\w+)", text, re.M)
    return match.group(1) if match else None


def design_files():
    """Every RTL and RAM macro file, in the order of their file lists."""
    names = []
    for listing in ("dv/macros/macros.f", "rtl/crn_top.f"):
        for text in (ROOT / listing).read_text().splitlines():
            text = text.split("#")[0].strip()
            if text and not text.startswith("-"):
                names.append(text)
    return names


PARAMETERS = {}


def prove(work, module, gold, gate, limit, product):
    """Yosys equivalence of one module between two files, every other module a black box."""
    work.mkdir(parents=True, exist_ok=True)
    names = design_files()
    others = sorted({found for name in names for found in re.findall(r"^\s*module\s+(\w+)", (ROOT / name).read_text(), re.M)} - {module})
    boxes = " ".join(f"--blackboxed-module {name}" for name in others)
    script = []
    for side, path in (("gold", gold), ("gate", gate)):
        files = " ".join(str(path) if name == product else str(ROOT / name) for name in names)
        script += [
            f"read_slang --top {module} {PARAMETERS.get(module, '')} {boxes} --ignore-assertions {files}",
            f"prep -top {module}",
            "flatten",
            "opt_clean -purge",
            f"rename {module} {side}",
            f"design -stash {side}",
        ]
    script += [
        "design -copy-from gold -as gold gold",
        "design -copy-from gate -as gate gate",
        "async2sync",
        "equiv_make gold gate equiv",
        "hierarchy -top equiv",
        "equiv_struct",
        "equiv_simple -seq 2",
        "equiv_induct -seq 2",
        "equiv_status -assert",
    ]
    (work / "equiv.ys").write_text("\n".join(script) + "\n")
    try:
        done = subprocess.run(["yosys", "-q", "-l", str(work / "equiv.log"), str(work / "equiv.ys")],
                              capture_output=True, text=True, timeout=limit)
    except subprocess.TimeoutExpired:
        return "TIMEOUT"
    log = (work / "equiv.log").read_text() if (work / "equiv.log").exists() else ""
    if done.returncode == 0 and "Equivalence successfully proven" in log:
        return "PROVED"
    return "FAILED"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=str(ROOT / "build" / "schemata_proof"))
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--limit", type=int, default=600, help="seconds per proof")
    parser.add_argument("--part", choices=("all", "zero", "rows"), default="all",
                        help="selection 0 against the product, each row against its mutant, or both")
    parser.add_argument("--parameter", action="append", default=[],
                        help="MODULE:NAME=VALUE, a smaller size for a module whose proof does not finish")
    parser.add_argument("ids", nargs="*", help="rows, default every row with a simulation command")
    args = parser.parse_args()
    for item in args.parameter:
        module, _, setting = item.partition(":")
        PARAMETERS[module] = f"{PARAMETERS.get(module, '')} -G {setting}".strip()
    if not shutil.which("yosys"):
        print("FAIL yosys not found")
        return 1

    table = read_table(ROOT / "dv/mutants/mutants.tsv")
    wanted = args.ids or [i for i, f in table.items() if f[8] not in ("", "-") and not f[8].startswith("equiv ")]
    scripts = collections.defaultdict(list)
    for row in wanted:
        scripts[table[row][8].split()[0]].append(row)
    out = pathlib.Path(args.out)

    # Each script's copy at selection 0 against the product, and each row's selection against its mutant
    jobs = []
    for script, ids in sorted(scripts.items()):
        tag = script.replace("/", "_")
        report = generate(out / tag / "copy", ids, table=table)
        chosen = [r[0] for r in report if r[1] == "selectable"]
        files = sorted({table[r][3] for r in chosen})
        zero = out / tag / "fixed_0"
        if args.part != "rows":
            generate(zero, chosen, fixed=0, table=table)
        for name in files if args.part != "rows" else []:
            module = module_of((ROOT / name).read_text())
            jobs.append((f"{script} {name} selection 0", module, ROOT / name, zero / name, out / tag / "proof_0" / pathlib.Path(name).stem, name))
        for row in chosen if args.part != "zero" else []:
            number = int(row[1:])
            fixed = out / tag / f"fixed_{number}"
            generate(fixed, chosen, fixed=number, table=table)
            name, line, old, new = table[row][3], int(table[row][4]), table[row][5], table[row][6]
            mutant = out / tag / f"mutant_{row}.sv"
            mutant.write_text(mutate((ROOT / name).read_text(), line, old, new))
            jobs.append((f"{script} {row}", module_of(mutant.read_text()), mutant, fixed / name, out / tag / f"proof_{row}", name))
        print(f"schemata proof: {script}: {len(chosen)} rows in {len(files)} files", flush=True)

    # Selection 0 first, because every baseline stands on it, then the rows
    # of every script in turn
    turn = collections.Counter()
    order = {}
    for job in jobs:
        script = job[0].split()[0]
        order[job[0]] = turn[script]
        turn[script] += 1
    jobs.sort(key=lambda job: ("selection 0" not in job[0], order[job[0]]))
    if args.part != "all":
        jobs = [job for job in jobs if ("selection 0" in job[0]) == (args.part == "zero")]
    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(prove, work, module, gold, gate, args.limit, product): name
                   for name, module, gold, gate, work, product in jobs}
        for future in concurrent.futures.as_completed(futures):
            verdict = future.result()
            if verdict == "PROVED":
                print(f"PASS {futures[future]} equivalent", flush=True)
                passed += 1
            else:
                print(f"FAIL {futures[future]} {verdict.lower()}", flush=True)
                failed += 1
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
