#!/usr/bin/env python3
"""Line, branch and cover point figures from the merged coverage data."""
import argparse
import glob
import os
import re
import sys

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

# The register testbench drives the error inputs of aln_csr directly, so the
# error classes count only when raised inside the whole block.
TOP_ONLY = {"aln_cover_csr_errors": "aln_top."}

COVER_LABEL = re.compile(r"^\s*(\w+)\s*:\s*cover\s+property\b")


def fail(text):
    sys.exit(f"coverage: {text}")


def read_info(path, root):
    files = {}
    current = None
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("SF:"):
                name = os.path.relpath(os.path.realpath(os.path.join(root, line[3:])), root)
                current = files.setdefault(name, {"lines": {}, "branches": {}})
            elif line.startswith("DA:") and current is not None:
                number, count = line[3:].split(",")[:2]
                lines = current["lines"]
                lines[int(number)] = lines.get(int(number), 0) + int(count)
            elif line.startswith("BRDA:") and current is not None:
                number, block, branch, count = line[5:].split(",")
                key = (int(number), block, branch)
                hits = 0 if count == "-" else int(count)
                current["branches"][key] = current["branches"].get(key, 0) + hits
            elif line == "end_of_record":
                current = None
            elif line and not line.startswith(("TN:", "FN", "LF:", "LH:", "BRF:", "BRH:")):
                fail(f"unexpected line in {path}: {line}")
    return files


def function_lines(text, name):
    """Line numbers from 'function ... name(' to its endfunction."""
    lines = text.split("\n")
    result = set()
    inside = False
    for number, line in enumerate(lines, start=1):
        if not inside and re.search(r"\bfunction\b.*\b" + re.escape(name) + r"\s*\(", line):
            inside = True
        if inside:
            result.add(number)
            if re.search(r"\bendfunction\b", line):
                inside = False
    return result


def read_exclusions(path, root):
    """Excluded lines per file, each entry with its reason and its lines."""
    entries = []
    with open(path) as handle:
        for number, line in enumerate(handle, start=1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != 4 or not fields[3].strip():
                fail(f"{path}:{number}: want file, kind, what and reason separated by tabs")
            source, kind, what, reason = fields
            full = os.path.join(root, source)
            if not os.path.exists(full):
                fail(f"{path}:{number}: {source} does not exist")
            text = open(full).read()
            if kind == "function":
                lines = function_lines(text, what)
            elif kind == "text":
                lines = {n for n, code in enumerate(text.split("\n"), start=1)
                         if what in code.split("//")[0]}
            else:
                fail(f"{path}:{number}: unknown kind {kind} (function or text)")
            if not lines:
                fail(f"{path}:{number}: {kind} {what} not found in {source}")
            entries.append((source, kind, what, reason, lines))
    return entries


def read_covers(path):
    """Cover counts from a coverage data file: (module, label) -> {hierarchy: count}."""
    covers = {}
    with open(path, "rb") as handle:
        for raw in handle:
            if not raw.startswith(b"C '"):
                continue
            key, _, count = raw.decode(errors="replace").rstrip("\n")[3:].rpartition("' ")
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            if fields.get("t") != "user" or not fields.get("page", "").startswith("v_user/"):
                continue
            # A parameterized module gets a suffix (__T19) from Verilator
            module = fields["page"][len("v_user/"):].split("__")[0]
            label = fields.get("o", "")
            covers.setdefault((module, label), {})[fields.get("h", "")] = int(count)
    return covers


def named_covers(root):
    """Every labelled cover property of the bind modules, in file order."""
    names = []
    for path in sorted(glob.glob(os.path.join(root, "dv/coverage/aln_cover_*.sv"))):
        module = os.path.basename(path)[:-3]
        for line in open(path):
            match = COVER_LABEL.match(line)
            if match:
                names.append((module, match.group(1)))
    return names


def percent(hit, found):
    return f"{100.0 * hit / found:6.1f}%" if found else "    -  "


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--info", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--root", required=True)
    parser.add_argument("--tests", help="folder with one folder of data files per test")
    args = parser.parse_args()
    root = os.path.realpath(args.root)
    status = 0

    # Lines and branches of the shipped RTL
    files = read_info(args.info, root)
    if not files:
        fail(f"no file in {args.info}")
    with open(args.filelist) as handle:
        sources = [line.strip() for line in handle if line.strip().endswith(".sv")]
    exclusions = read_exclusions(args.exclusions, root)
    excluded = {}
    for source, _, _, _, lines in exclusions:
        excluded.setdefault(source, set()).update(lines)

    rows = []
    total = [0, 0, 0, 0]
    dropped = [0, 0]
    for source in sources:
        record = files.get(source)
        if record is None:
            rows.append((source, None))
            continue
        skip = excluded.get(source, set())
        lines = {n: c for n, c in record["lines"].items() if n not in skip}
        branches = {k: c for k, c in record["branches"].items() if k[0] not in skip}
        dropped[0] += len(record["lines"]) - len(lines)
        dropped[1] += len(record["branches"]) - len(branches)
        counts = (len(lines), sum(1 for c in lines.values() if c),
                  len(branches), sum(1 for c in branches.values() if c))
        total = [a + b for a, b in zip(total, counts)]
        rows.append((source, counts))

    print(f"{'file':40} {'lines':>13} {'':7} {'branches':>13}")
    for source, counts in rows:
        if counts is None:
            print(f"{source:40} no coverage points (a package, or not instantiated)")
            continue
        found, hit, branch_found, branch_hit = counts
        print(f"{source:40} {hit:6}/{found:<6} {percent(hit, found)} "
              f"{branch_hit:6}/{branch_found:<6} {percent(branch_hit, branch_found)}")
    found, hit, branch_found, branch_hit = total
    if not found or not branch_found:
        fail("no file of the list has coverage points")
    print(f"{'all':40} {hit:6}/{found:<6} {percent(hit, found)} "
          f"{branch_hit:6}/{branch_found:<6} {percent(branch_hit, branch_found)}")
    print(f"excluded: {dropped[0]} lines and {dropped[1]} branches in {len(exclusions)} entries"
          f" of {os.path.relpath(args.exclusions, root)}")
    line_figure = 100.0 * hit / found
    branch_figure = 100.0 * branch_hit / branch_found
    if line_figure < LINE_TARGET:
        print(f"coverage: lines {line_figure:.1f}% below {LINE_TARGET}%")
        status = 1
    if branch_figure < BRANCH_TARGET:
        print(f"coverage: branches {branch_figure:.1f}% below {BRANCH_TARGET}%")
        status = 1

    # Cover points
    covers = read_covers(args.data)
    names = named_covers(root)
    hitters = {}
    if args.tests:
        for folder in sorted(glob.glob(os.path.join(args.tests, "*"))):
            test = os.path.basename(folder)
            for path in glob.glob(os.path.join(folder, "*.dat")):
                for key, counts in read_covers(path).items():
                    prefix = TOP_ONLY.get(key[0], "")
                    if any(c for h, c in counts.items() if h.startswith(prefix)):
                        hitters.setdefault(key, set()).add(test)
    if not names:
        fail("no cover point found in dv/coverage")
    missed = []
    print()
    print(f"{'cover point':48} {'hits':>10}  tests that hit it")
    for module, label in names:
        counts = covers.get((module, label))
        if counts is None:
            print(f"{module + '.' + label:48} {'no data':>10}")
            missed.append(f"{module}.{label} (not in the data, module not bound)")
            continue
        prefix = TOP_ONLY.get(module, "")
        hits = sum(c for h, c in counts.items() if h.startswith(prefix))
        tests = sorted(hitters.get((module, label), set()))
        shown = " ".join(tests[:4]) + (f" and {len(tests) - 4} more" if len(tests) > 4 else "")
        print(f"{module + '.' + label:48} {hits:10}  {shown}")
        if hits == 0:
            missed.append(f"{module}.{label}")
    print(f"{len(names) - len(missed)} of {len(names)} cover points hit")
    for name in missed:
        print(f"coverage: cover point not hit: {name}")
    if missed:
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
