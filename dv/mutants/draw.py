#!/usr/bin/env python3
"""Draws mutants from the unit RTL and appends them to the mutant table."""

import argparse
import os
import random
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from units import UNITS  # noqa: E402

HEADER = [
    "# Deliberate test bugs. Each row is applied to a copy of the RTL by run.py",
    "# and must make at least one of the listed tests fail.",
    "id\tunit\tkind\tfile\tline\toperator\told\tnew\ttests",
]

# Operators
# Each takes the line text and returns the mutated text, or None where it does
# not apply. Control operators act on conditions, state and reset values.
CONTROL = {
    "invert_condition": lambda text: sub_once(text, r"\bif \((.*)\)(\s*begin)?\s*$",
                                              lambda m: f"if (!({m.group(1)})){m.group(2) or ''}"),
    "swap_eq_ne": lambda text: swap(text, r"==|!=", {"==": "!=", "!=": "=="}),
    "swap_lt_le": lambda text: swap(text, r"(?<![<=!])<=?(?!<)(?=\s)", {"<": "<=", "<=": "<"},
                                    skip_assign=True),
    "swap_and_or_logical": lambda text: swap(text, r"&&|\|\|", {"&&": "||", "||": "&&"}),
    "reset_value": lambda text: swap(text, r"<= '0;|<= '1;|<= 1'b0;|<= 1'b1;",
                                     {"<= '0;": "<= '1;", "<= '1;": "<= '0;",
                                      "<= 1'b0;": "<= 1'b1;", "<= 1'b1;": "<= 1'b0;"}),
}
DATA = {
    "swap_and_or": lambda text: swap(text, r"(?<![&|])[&|](?![&|=])", {"&": "|", "|": "&"}),
    # A width in a cast such as (Width + 1)'(x) is no off-by-one
    "off_by_one": lambda text: swap(text, r"[+-] 1\b(?!'|\)')", {"+ 1": "+ 2", "- 1": "- 2"}),
    "flip_constant": lambda text: swap(text, r"1'b[01]", {"1'b0": "1'b1", "1'b1": "1'b0"}),
}


def sub_once(text, pattern, replace):
    match = re.search(pattern, text)
    if not match:
        return None
    return text[:match.start()] + replace(match) + text[match.end():]


def swap(text, pattern, table, skip_assign=False):
    for match in re.finditer(pattern, text):
        token = match.group(0)
        # A nonblocking assignment looks like a less-equal compare
        if skip_assign and token == "<=" and re.match(r"^\s*[\w\[\]\.:']+\s*<=", text):
            continue
        if token in table:
            return text[:match.start()] + table[token] + text[match.end():]
    return None


def candidate_lines(path):
    """Lines of synthesizable logic, outside comments and assertion blocks."""
    lines = open(path).read().split("\n")
    result = []
    checks = 0
    in_reset = False
    for number, text in enumerate(lines, start=1):
        stripped = text.strip()
        if re.search(r"\bif \(!rst_ni\)", stripped):
            in_reset = True
            continue
        if in_reset and stripped.startswith("end"):
            in_reset = False
        if stripped.startswith("`ifndef SYNTHESIS"):
            checks += 1
        elif checks and stripped.startswith("`endif"):
            checks -= 1
            continue
        if checks or not stripped or stripped.startswith("//"):
            continue
        if re.match(r"(parameter|localparam|typedef|import|module|input|output|assert|"
                    r"assume|cover|for |\$)", stripped) or "$error" in stripped:
            continue
        code = stripped.split("//")[0].rstrip()
        result.append((number, code, in_reset))
    return result


def draw(unit, count, rng, taken):
    """About half control, half data mutants from the unit's files."""
    spec = UNITS[unit]
    options = {"control": [], "data": []}
    for path in spec["files"]:
        for number, code, in_reset in candidate_lines(path):
            if (path, number) in taken:
                continue
            for kind, operators in (("control", CONTROL), ("data", DATA)):
                for name, operator in operators.items():
                    # Reset values are only changed inside the reset branch
                    if (name == "reset_value") != in_reset:
                        continue
                    mutated = operator(code)
                    if mutated is not None and mutated != code:
                        options[kind].append((path, number, name, code, mutated))
    picks = []
    wanted = {"control": (count + 1) // 2, "data": count // 2}
    for kind in ("control", "data"):
        pool = options[kind]
        rng.shuffle(pool)
        for entry in pool:
            if len([p for p in picks if p[0] == kind]) >= wanted[kind]:
                break
            if (entry[0], entry[1]) in taken:
                continue
            taken.add((entry[0], entry[1]))
            picks.append((kind,) + entry)
    return picks


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--count", type=int, default=5)
    parser.add_argument("--units", nargs="*", default=sorted(UNITS))
    args = parser.parse_args()

    rows = []
    if os.path.exists(args.table):
        rows = [line for line in open(args.table).read().split("\n")
                if line and not line.startswith("#") and not line.startswith("id\t")]
    taken = {(row.split("\t")[3], int(row.split("\t")[4])) for row in rows}
    next_id = len(rows) + 1

    for unit in args.units:
        rng = random.Random(f"{args.seed}-{unit}")
        for kind, path, number, name, old, new in draw(unit, args.count, rng, taken):
            tests = ",".join(UNITS[unit]["tests"])
            rows.append("\t".join([f"m{next_id:03d}", unit, kind, path, str(number), name,
                                   old, new, tests]))
            next_id += 1

    with open(args.table, "w") as out:
        out.write("\n".join(HEADER + rows) + "\n")
    print(f"{len(rows)} mutants in {args.table}")


if __name__ == "__main__":
    main()
