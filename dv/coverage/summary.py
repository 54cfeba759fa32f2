#!/usr/bin/env python3
"""Line and branch coverage per RTL file from the merged lcov file."""
import os
import sys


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
                lines[number] = lines.get(number, 0) + int(count)
            elif line.startswith("BRDA:") and current is not None:
                number, block, branch, count = line[5:].split(",")
                key = (number, block, branch)
                hits = 0 if count == "-" else int(count)
                current["branches"][key] = current["branches"].get(key, 0) + hits
            elif line == "end_of_record":
                current = None
            elif line and not line.startswith(("TN:", "FN", "LF:", "LH:", "BRF:", "BRH:")):
                sys.exit(f"coverage summary: unexpected line in {path}: {line}")
    return files


def main():
    info, filelist, root = sys.argv[1:4]
    root = os.path.realpath(root)
    files = read_info(info, root)
    with open(filelist) as handle:
        sources = [line.strip() for line in handle if line.strip().endswith(".sv")]

    if not files:
        sys.exit(f"coverage summary: no file in {info}")
    rows = []
    total = [0, 0, 0, 0]
    for source in sources:
        record = files.get(source)
        if record is None:
            if not source.endswith("_pkg.sv"):
                rows.append((source, None))
            continue
        lines = record["lines"]
        branches = record["branches"]
        counts = (len(lines), sum(1 for c in lines.values() if c),
                  len(branches), sum(1 for c in branches.values() if c))
        total = [a + b for a, b in zip(total, counts)]
        rows.append((source, counts))

    def percent(hit, found):
        return f"{100.0 * hit / found:6.1f}%" if found else "    -  "

    print(f"{'file':40} {'lines':>13} {'':7} {'branches':>13} {'':7}")
    for source, counts in rows:
        if counts is None:
            print(f"{source:40} no coverage points (not instantiated, or assignments only)")
            continue
        found, hit, branch_found, branch_hit = counts
        print(f"{source:40} {hit:6}/{found:<6} {percent(hit, found)} "
              f"{branch_hit:6}/{branch_found:<6} {percent(branch_hit, branch_found)}")
    found, hit, branch_found, branch_hit = total
    if not found:
        sys.exit("coverage summary: no file of the list has coverage points")
    print(f"{'all':40} {hit:6}/{found:<6} {percent(hit, found)} "
          f"{branch_hit:6}/{branch_found:<6} {percent(branch_hit, branch_found)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
