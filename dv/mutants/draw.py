#!/usr/bin/env python3
"""Draws mutants from the unit RTL and appends them to the mutant table."""

import argparse
import os
import random
import re
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run import ANCHOR, anchor_of, locate, mutate, shifted  # noqa: E402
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


def read(table):
    """Rows of the table, and the notes of rows that have left it."""
    rows, gone = [], []
    if os.path.exists(table):
        for line in open(table).read().split("\n"):
            if line.startswith(ANCHOR):
                continue
            if re.match(r"# m\d+ ", line):
                gone.append(line)
            elif line and not line.startswith("#") and not line.startswith("id\t"):
                rows.append(line)
    return rows, gone


def write(table, rows, gone, commit):
    with open(table, "w") as out:
        out.write("\n".join(HEADER + [ANCHOR + commit] + rows + gone) + "\n")


def head():
    return subprocess.run(["git", "rev-parse", "HEAD"], check=True, capture_output=True,
                          text=True).stdout.strip()


def reanchor(rows, gone, commit, base):
    """Moves each row to the line its old text now sits on, at the commit.

    A row whose text is gone, or only found at two equally near lines, leaves
    the table with a note. Nothing else in the row changes, except blanks
    that Verible realigned.
    """
    kept = []
    for line in rows:
        fields = line.split("\t")
        row = dict(zip(["id", "unit", "kind", "file", "line", "operator", "old", "new"], fields))
        text = subprocess.run(["git", "show", f"{commit}:{row['file']}"], capture_output=True,
                              text=True).stdout.split("\n")
        number = locate(text, row, shifted(".", base, commit, row["file"], int(row["line"])))
        if number is None:
            gone.append(f"# {row['id']} left the table: its old text is gone from {row['file']}"
                        f" at {commit[:10]} ({row['old']})")
            print(f"{row['id']}: text gone, row leaves the table")
            continue
        code = text[number - 1].strip().split("//")[0].rstrip()
        if number != int(row["line"]) or code != row["old"]:
            print(f"{row['id']}: line {row['line']} -> {number}")
            fields[4] = str(number)
            fields[7] = mutate(code, row).strip()
            fields[6] = code
        kept.append("\t".join(fields))
    return kept


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--seed", type=int)
    parser.add_argument("--count", type=int, default=5)
    parser.add_argument("--units", nargs="*", default=sorted(UNITS))
    parser.add_argument("--reanchor", metavar="COMMIT",
                        help="move rows to where their text sits at COMMIT instead of drawing")
    parser.add_argument("--retire", nargs=2, metavar=("ID", "REASON"),
                        help="take one row out of the table with its reason")
    args = parser.parse_args()

    rows, gone = read(args.table)
    if args.reanchor:
        commit = subprocess.run(["git", "rev-parse", args.reanchor], check=True,
                                capture_output=True, text=True).stdout.strip()
        rows = reanchor(rows, gone, commit, anchor_of(args.table))
        write(args.table, rows, gone, commit)
        return
    if args.retire:
        name, reason = args.retire
        leaving = [row for row in rows if row.split("\t")[0] == name]
        if not leaving:
            sys.exit(f"draw: no row {name}")
        rows.remove(leaving[0])
        gone.append(f"# {name} left the table: {reason}")
        write(args.table, rows, gone, anchor_of(args.table))
        return
    if args.seed is None:
        sys.exit("draw: --seed is needed to draw")

    # Ids are never reused, also of rows that left the table
    taken = {(row.split("\t")[3], int(row.split("\t")[4])) for row in rows}
    numbers = [int(re.match(r"#? ?m(\d+)", line).group(1)) for line in rows + gone]
    next_id = max(numbers, default=0) + 1

    for unit in args.units:
        rng = random.Random(f"{args.seed}-{unit}")
        for kind, path, number, name, old, new in draw(unit, args.count, rng, taken):
            tests = ",".join(UNITS[unit]["tests"])
            rows.append("\t".join([f"m{next_id:03d}", unit, kind, path, str(number), name,
                                   old, new, tests]))
            next_id += 1

    # New rows are drawn from the checked-out files, which must match HEAD
    write(args.table, rows, gone, head())
    print(f"{len(rows)} mutants in {args.table}")


if __name__ == "__main__":
    main()
