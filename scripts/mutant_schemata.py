#!/usr/bin/env python3
"""Mutant schemata generator."""

import argparse
import pathlib
import re
import sys
from collections import defaultdict

SELECT = "crn_mutant_sel"

# A single assignment or return, optionally behind a case label
STATEMENT = re.compile(
    r"^(?P<label>(?:[A-Za-z_][\w']*(?:::\w+)?|default)(?:\s*,\s*[A-Za-z_][\w']*)*\s*:\s*)?"
    r"(?P<body>(?:return\b[^;]*|[A-Za-z_]\w*(?:\s*\[[^\]]*\]|\.[A-Za-z_]\w*)*\s*(?:<=|=)(?!=)[^;]*);)$"
)
ASSIGN = re.compile(r"^assign\s+(?P<left>[^=]+?)\s*=(?!=)\s*(?P<right>[^;]*);$")
IF_HEADER = re.compile(r"^(?P<pre>(?:end\s+)?(?:else\s+)?(?:(?:unique0?|priority)\s+)?if\s*)\(")
DECLARATION = re.compile(
    r"^(localparam|parameter|typedef|logic|wire|reg|bit|byte|int|integer|genvar|input|output|inout|"
    r"module|import|function|task|for|generate|always\w*|initial|assert|assume|cover)\b"
)
KEYWORDS = re.compile(r"\b(begin|end|if|else|case|endcase|fork|join)\b")


def strip_comment(text):
    code, _, _ = text.partition("//")
    return code.rstrip()


def match_paren(text, start):
    """Index of the parenthesis that closes the one at start, or None."""
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return None


def top_level_comma(text):
    depth = 0
    for char in text:
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif char == "," and depth == 0:
            return True
    return False


def choice(rows, old):
    """Nested selection between each row's text and the old text."""
    text = f"({old})"
    for number, new in reversed(rows):
        text = f"({SELECT} == {number}) ? ({new}) : {text}"
    return text


def form(old, new):
    """Shape of one row's change: (kind, prefix, suffix, old part, new part), or a reason."""
    old_code, new_code = strip_comment(old), strip_comment(new)
    if old.strip() != old_code.strip() or new.strip() != new_code.strip():
        return "a comment on the line"
    if DECLARATION.match(old_code):
        return "a declaration or block header"

    # Whole statement
    old_match, new_match = STATEMENT.match(old_code), STATEMENT.match(new_code)
    if old_match and new_match and (old_match["label"] or "") == (new_match["label"] or ""):
        if not KEYWORDS.search(old_match["body"]) and not KEYWORDS.search(new_match["body"]):
            return ("statement", old_match["label"] or "", "", old_match["body"], new_match["body"])

    # Statement behind an unchanged if or else on the same line
    old_split, new_split = guard(old_code), guard(new_code)
    if old_split and new_split and old_split[0] == new_split[0]:
        old_match, new_match = STATEMENT.match(old_split[1]), STATEMENT.match(new_split[1])
        if old_match and new_match and not old_match["label"] and not new_match["label"]:
            if not KEYWORDS.search(old_split[1]) and not KEYWORDS.search(new_split[1]):
                return ("statement", old_split[0], "", old_split[1], new_split[1])

    # Continuous assignment with the same left side
    old_match, new_match = ASSIGN.match(old_code), ASSIGN.match(new_code)
    if old_match and new_match:
        if old_match["left"] != new_match["left"]:
            return "the left side changes"
        return ("assign", f"assign {old_match['left']} = ", ";", old_match["right"], new_match["right"])

    # If header with the same tail
    old_match, new_match = IF_HEADER.match(old_code), IF_HEADER.match(new_code)
    if old_match and new_match and old_match["pre"] == new_match["pre"]:
        old_end = match_paren(old_code, old_match.end() - 1)
        new_end = match_paren(new_code, new_match.end() - 1)
        if old_end is not None and new_end is not None and old_code[old_end:] == new_code[new_end:]:
            tail = old_code[old_end + 1:]
            if tail.strip() in ("", "begin") or tail.strip().startswith("begin :"):
                return ("condition", old_code[: old_match.end()], old_code[old_end:],
                        old_code[old_match.end(): old_end], new_code[new_match.end(): new_end])

    # Literal, or name with a unary operator, that changes on its own
    shape = term(old_code, new_code)
    if shape:
        return shape

    # Smallest parenthesised expression around the change
    first = 0
    while first < min(len(old_code), len(new_code)) and old_code[first] == new_code[first]:
        first += 1
    last = 0
    while last < min(len(old_code), len(new_code)) - first and old_code[-1 - last] == new_code[-1 - last]:
        last += 1
    for start in range(first - 1, -1, -1):
        if old_code[start] != "(":
            continue
        old_end = match_paren(old_code, start)
        new_end = match_paren(new_code, start)
        if old_end is None or new_end is None or old_end < len(old_code) - last - 1:
            continue
        if old_code[old_end:] != new_code[new_end:]:
            continue
        before = old_code[:start].rstrip()
        inner_old, inner_new = old_code[start + 1: old_end], new_code[start + 1: new_end]
        if re.search(r"\.[a-z]\w*\s*$", before) and expression(inner_old) and expression(inner_new):
            # A port connected to an expression is an input, so it takes a choice
            return ("operand", old_code[: start + 1], old_code[old_end:], inner_old, inner_new)
        if re.search(r"(\.\w+|#|\bfor|\$\w+)\s*$", before) or top_level_comma(inner_old) or top_level_comma(inner_new):
            return "a port, parameter, loop or argument list"
        if not before.rstrip().endswith(("=", "(", "?", ":", "&&", "||", "!", "'", "if", "case")) and not re.search(r"[=<>!&|^+\-*~?:(]\s*$", before) and not re.search(r"\bif\s*$|\bcase\s*$", before):
            return "no whole operand around the change"
        return ("operand", old_code[: start + 1], old_code[old_end:], inner_old, inner_new)
    return "no whole operand around the change"


def guard(code):
    """Split a line into its leading if or else and the statement behind it."""
    match = re.match(r"^(?:end\s+)?(?:else\s+)?", code)
    start = match.end()
    rest = code[start:]
    if rest.startswith("if"):
        open_index = code.index("(", start) if "(" in code[start:] else -1
        if open_index < 0 or code[start + 2: open_index].strip():
            return None
        close = match_paren(code, open_index)
        if close is None:
            return None
        start = close + 1
    elif not match.group(0).strip():
        return None
    body = code[start:].strip()
    if not body:
        return None
    return code[: len(code) - len(code[start:].lstrip())], body


def term(old_code, new_code):
    """A literal or unary name that differs between the lines, as an operand."""
    first = 0
    while first < min(len(old_code), len(new_code)) and old_code[first] == new_code[first]:
        first += 1
    last = 0
    while last < min(len(old_code), len(new_code)) - first and old_code[-1 - last] == new_code[-1 - last]:
        last += 1
    word = re.compile(r"[\w'.]")
    start = first
    while start > 0 and word.match(old_code[start - 1]):
        start -= 1
    while start > 0 and old_code[start - 1] in "!~":
        start -= 1
    old_stop, new_stop = len(old_code) - last, len(new_code) - last
    while old_stop < len(old_code) and word.match(old_code[old_stop]):
        old_stop += 1
        new_stop += 1
    old_part, new_part = old_code[start:old_stop], new_code[start:new_stop]
    operand = re.compile(r"^[!~]*(?:[A-Za-z_]\w*(?:\.\w+)*|\d*'[bdh][0-9a-fA-F_xz]+|'[01]|\d+)$")
    if not operand.match(old_part) or not operand.match(new_part):
        return None
    before, after = old_code[:start].rstrip(), old_code[old_stop:].lstrip()
    if before and not re.search(r"([=?:(&|^+\-*<>]|\bif|\breturn)$", before):
        return None
    if re.search(r"(\.\w+|#|\$\w+)\s*\($", before):
        return None
    if after and not re.match(r"^([);,?:&|^+\-*<>=!]|$)", after):
        return None
    if old_code[old_stop:] != new_code[new_stop:]:
        return None
    return ("operand", old_code[:start], old_code[old_stop:], old_part, new_part)


def expression(text):
    """Whether a port connection is a literal or an operator expression, never a variable."""
    text = text.strip()
    if re.match(r"^(\d*'[bdh][0-9a-fA-F_xz]+|'[01]|\d+)$", text):
        return True
    outside = re.sub(r"\[[^\]]*\]", "", text)
    return bool(re.search(r"\|\||&&|[!~^+\-*<>=?]|[^&]&[^&]|[^|]\|[^|]", outside)) and not top_level_comma(text) and not outside.startswith("{")


def render(indent, shape, rows):
    kind, prefix, suffix, old, _ = shape
    if kind == "statement":
        text = "begin"
        for index, (number, new) in enumerate(rows):
            text += f" {'if' if index == 0 else 'else if'} ({SELECT} == {number}) {new}"
        return f"{indent}{prefix}{text} else {old} end"
    if kind == "operand":
        # Bracket the choice, because ?: binds looser than the operators around it
        return f"{indent}{prefix}({choice(rows, old)}){suffix}"
    return f"{indent}{prefix}{choice(rows, old)}{suffix}"


def header_end(lines, module_line):
    """Line index that ends the module header at and after module_line."""
    depth = 0
    seen = False
    for index in range(module_line, len(lines)):
        for char in strip_comment(lines[index]):
            if char == "(":
                depth += 1
            elif char == ")":
                depth -= 1
                if depth == 0:
                    seen = True
            elif char == ";" and depth == 0 and seen:
                return index
    return None


def declaration(indent, fixed):
    if fixed is not None:
        return [f"{indent}localparam int unsigned {SELECT} = {fixed};"]
    return [
        f"{indent}// Mutant selection, generated by scripts/mutant_schemata.py",
        f"{indent}// A build whose options leave out every rewritten line reads nothing of it",
        f"{indent}/* verilator lint_off UNUSEDSIGNAL */",
        f"{indent}int unsigned {SELECT};",
        f"{indent}/* verilator lint_on UNUSEDSIGNAL */",
        f"{indent}initial begin",
        f"{indent}  if (!$value$plusargs(\"crn_mutant=%d\", {SELECT})) {SELECT} = 0;",
        f"{indent}end",
    ]


def locate(lines, line, old):
    hits = [i for i, text in enumerate(lines) if text.strip() == old]
    if not hits:
        return None
    return min(hits, key=lambda i: (abs(i + 1 - line), i))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--tree", required=True, help="copy whose files are rewritten in place")
    parser.add_argument("--fixed", type=int, help="make the selection this constant")
    parser.add_argument("--report", help="write id, verdict and reason here")
    parser.add_argument("ids", nargs="+")
    args = parser.parse_args()

    table = {}
    for text in pathlib.Path(args.table).read_text().splitlines()[1:]:
        fields = text.split("\t")
        if len(fields) >= 7:
            table[fields[0]] = fields
    tree = pathlib.Path(args.tree)

    # Place each row on its line
    verdicts = {}
    by_file = defaultdict(lambda: defaultdict(list))
    for row in args.ids:
        if row not in table:
            verdicts[row] = ("own", "not in the table")
            continue
        _, _, _, name, line, old, new = table[row][:7]
        path = tree / name
        if not path.is_file():
            verdicts[row] = ("own", "file missing")
            continue
        index = locate(path.read_text().split("\n"), int(line), old)
        if index is None:
            verdicts[row] = ("own", "line gone")
            continue
        by_file[name][index].append(row)

    for name, spots in by_file.items():
        path = tree / name
        lines = path.read_text().split("\n")
        inserts = {}
        for index, rows in sorted(spots.items()):
            text = lines[index]
            indent = text[: len(text) - len(text.lstrip())]
            modules = [i for i in range(index, -1, -1) if re.match(r"^\s*module\b", lines[i])]
            if not modules:
                for row in rows:
                    verdicts[row] = ("own", "not inside a module")
                continue
            chosen, names, shape = [], [], None
            for row in sorted(rows, key=lambda r: int(r[1:])):
                result = form(table[row][5], table[row][6])
                if isinstance(result, str):
                    verdicts[row] = ("own", result)
                elif shape is None or result[:4] == shape[:4]:
                    shape = shape or result
                    chosen.append((int(row[1:]), result[4]))
                    names.append(row)
                    verdicts[row] = ("selectable", result[0])
                else:
                    verdicts[row] = ("own", "another row on the line has another shape")
            if not chosen:
                continue
            lines[index] = render(indent, shape, chosen)
            end = header_end(lines, modules[0])
            if end is None:
                for row in names:
                    verdicts[row] = ("own", "module header not found")
                lines[index] = text
                continue
            inserts[end] = "  "
        for end in sorted(inserts, reverse=True):
            lines[end + 1: end + 1] = declaration(inserts[end], args.fixed)
        if inserts:
            path.write_text("\n".join(lines))

    # Where each selectable row ended up in the generated file
    places = {}
    for name in by_file:
        for number, text in enumerate((tree / name).read_text().split("\n"), start=1):
            for found in re.findall(rf"{SELECT} == (\d+)\b", text):
                places[int(found)] = f"{name}:{number}"
    report = "".join(
        f"{row}\t{verdicts[row][0]}\t{verdicts[row][1]}\t{places.get(int(row[1:]), '-') if verdicts[row][0] == 'selectable' else '-'}\n"
        for row in args.ids)
    if args.report:
        pathlib.Path(args.report).write_text(report)
    else:
        sys.stdout.write(report)
    return 0


if __name__ == "__main__":
    sys.exit(main())
