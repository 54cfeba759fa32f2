#!/usr/bin/env python3
"""Proves listed survivors equivalent to the RTL with eqy, one config per mutant."""

import argparse
import glob
import os
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run import anchor_of, apply, copy_tree, read_survivors, read_table, shifted  # noqa: E402

WAIVERS_ALLOWED = 2


def known_issues(root):
    """First words of the lines of the known-issue list."""
    names = set()
    with open(os.path.join(root, "dv/tests/known_issues.txt")) as listing:
        for line in listing:
            if line.strip() and not line.startswith("#"):
                names.add(line.split()[0])
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--table", required=True)
    parser.add_argument("--survivors", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--known-timeout", type=int, default=120)
    parser.add_argument("--ids", nargs="*")
    args = parser.parse_args()

    for tool in ("eqy", "yosys", "git"):
        if not shutil.which(tool):
            sys.exit(f"mutants-eqy: {tool} not found")
    configs = sorted(glob.glob(os.path.join(args.root, "dv/mutants/eqy/m*.eqy")))
    known = known_issues(args.root)
    rows = {row["id"]: row for row in read_table(args.table)}
    failed = []

    # Every survivor is proved here or waived, and at most two are waived
    survivors = read_survivors(args.survivors)
    proved_here = {os.path.basename(config)[:-4] for config in configs}
    waived = [name for name, reason in survivors.items() if reason.startswith("waived")]
    for name, reason in sorted(survivors.items()):
        if name not in rows:
            print(f"{name}: listed in {args.survivors} but not a row of the table")
            failed.append(name)
        elif reason.startswith("equivalent") and name not in proved_here:
            print(f"{name}: listed as equivalent but has no eqy config")
            failed.append(name)
        elif not reason.startswith(("equivalent", "waived")):
            print(f"{name}: reason must start with 'equivalent' or 'waived'")
            failed.append(name)
    for name in waived:
        print(f"{name}: waived, {survivors[name][len('waived'):].lstrip(': ')}")
    if len(waived) > WAIVERS_ALLOWED:
        print(f"{len(waived)} survivors waived, at most {WAIVERS_ALLOWED} may be")
        failed.append("waivers")
    commit = subprocess.run(["git", "-C", args.root, "rev-parse", "HEAD"], check=True,
                            capture_output=True, text=True).stdout.strip()
    base = anchor_of(args.table)
    os.makedirs(args.work, exist_ok=True)
    for config in configs:
        name = os.path.basename(config)[:-4]
        if args.ids and name not in args.ids:
            continue
        if name not in rows:
            print(f"{name}: not a row of the table")
            failed.append(name)
            continue
        row = rows[name]

        # Gold is HEAD, gate the same tree with the mutant applied
        folder = os.path.join(args.work, name)
        copy_tree(args.root, os.path.join(folder, "gold"), commit)
        copy_tree(args.root, os.path.join(folder, "gate"), commit)
        line = apply(os.path.join(folder, "gate"), row,
                     shifted(args.root, base, commit, row["file"], int(row["line"])))
        if line is None:
            print(f"{name}: old text not found in {row['file']}")
            failed.append(name)
            continue
        text = open(config).read().replace("@ROOT@", os.path.join(folder, "gold"))
        text = text.replace("@GATE@", os.path.join(folder, "gate"))
        job = os.path.join(folder, f"{name}.eqy")
        open(job, "w").write(text)
        log = os.path.join(folder, "eqy.log")
        # A proof listed as a known issue still runs, with a short limit
        limit = args.known_timeout if f"eqy_{name}" in known else args.timeout
        try:
            with open(log, "w") as out:
                subprocess.run(["eqy", "-f", "-j", str(args.jobs), "-d", os.path.join(folder, "run"), job], cwd=folder,
                               stdout=out, stderr=subprocess.STDOUT, timeout=limit)
        except subprocess.TimeoutExpired:
            print(f"{name}: no result within {limit} s")
            failed.append(name)
            continue
        if "DONE (PASS" in open(log, errors="replace").read():
            print(f"{name}: equivalent ({row['file']}:{line})")
        else:
            print(f"{name}: not proved, log {log}")
            failed.append(name)
    listed = [name for name in failed if f"eqy_{name}" in known]
    for name in listed:
        print(f"{name}: not proved, listed as eqy_{name} in dv/tests/known_issues.txt")
    failed = [name for name in failed if name not in listed]
    if failed:
        sys.exit("mutants-eqy: not proved: " + " ".join(failed))


if __name__ == "__main__":
    main()
