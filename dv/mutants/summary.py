#!/usr/bin/env python3
"""Counts of a whole mutant run: simulated rows and eqy proofs together."""

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from eqy import WAIVERS_ALLOWED  # noqa: E402
from run import fails_as_listed, known_issues, read_survivors, read_table  # noqa: E402


def read_results(path):
    """Commit and rows of a results file, or None when it is missing."""
    if not os.path.exists(path):
        return None, {}
    commit = None
    rows = {}
    for line in open(path):
        if line.startswith("# commit "):
            commit = line.split()[2]
        elif line.strip():
            fields = line.rstrip("\n").split("\t")
            rows[fields[0]] = fields[1:]
    return commit, rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--table", required=True)
    parser.add_argument("--survivors", required=True)
    parser.add_argument("--simulated", required=True, help="results.tsv of run.py")
    parser.add_argument("--proved", required=True, help="results.tsv of eqy.py")
    args = parser.parse_args()

    rows = [row["id"] for row in read_table(args.table)]
    survivors = read_survivors(args.survivors)
    known = known_issues(args.root)
    sim_commit, simulated = read_results(args.simulated)
    eqy_commit, proved = read_results(args.proved)
    problems = []
    if sim_commit is None or eqy_commit is None:
        problems.append("a results file is missing")
    elif sim_commit != eqy_commit:
        problems.append(f"the simulations ran at {sim_commit[:10]} and the proofs at"
                        f" {eqy_commit[:10]}")

    counts = {name: [] for name in ("killed", "proved equivalent", "waived",
                                    "surviving as a known issue", "not decided")}
    for name in rows:
        reason = survivors.get(name, "")
        sim = simulated.get(name, [None, None])[1]
        proof = proved.get(name, [None])[0]
        if sim == "fail":
            counts["killed"].append(name)
            if reason or f"mut_{name}" in known:
                print(f"note: {name} is killed but still listed as a survivor")
        elif reason.startswith("equivalent") and proof == "proved":
            counts["proved equivalent"].append(name)
        elif (reason.startswith("equivalent")
              and fails_as_listed(known, f"eqy_{name}", "eqy", proof)):
            # The proof fails as the known-issue list expects; the row is
            # still undecided
            counts["not decided"].append(name)
            print(f"{name}: equivalence not proved ({proof}),"
                  f" listed as eqy_{name} in dv/tests/known_issues.txt")
        elif reason.startswith("waived") and sim == "survived":
            counts["waived"].append(name)
        elif sim == "survived" and fails_as_listed(known, f"mut_{name}", "mutant", "survived"):
            counts["surviving as a known issue"].append(name)
        elif sim == "survived":
            counts["not decided"].append(name)
            problems.append(f"{name} survives and is not listed")
        else:
            counts["not decided"].append(name)
            problems.append(f"{name}: {sim or proof or 'not run'}")

    print(f"{len(rows)} rows:")
    for label, names in counts.items():
        shown = "" if label == "killed" else " ".join(names)
        print(f"  {label:28} {len(names):3}  {shown}")
    if len(counts["waived"]) > WAIVERS_ALLOWED:
        problems.append(f"{len(counts['waived'])} rows waived, at most {WAIVERS_ALLOWED} may be")
    for problem in problems:
        print(f"mutants: {problem}")
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
