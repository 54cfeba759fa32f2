#!/usr/bin/env python3
"""Applies each mutant of the table to a copy of the tree and runs its unit's tests."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from units import UNITS  # noqa: E402

BUILD_ERROR = re.compile(r"Exiting due to \d+ error|\.(cpp|h|sv):\d+:\d+: error:")


def read_table(path):
    rows = []
    for line in open(path).read().split("\n"):
        if not line or line.startswith("#") or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        rows.append(dict(zip(["id", "unit", "kind", "file", "line", "operator", "old", "new",
                              "tests"], fields)))
    return rows


def read_survivors(path):
    survivors = {}
    if os.path.exists(path):
        for line in open(path):
            if line.strip() and not line.startswith("#"):
                name, _, reason = line.rstrip("\n").partition(" ")
                survivors[name] = reason.strip()
    return survivors


def copy_tree(root, target):
    if os.path.exists(target):
        shutil.rmtree(target)
    os.makedirs(target)
    archive = subprocess.run(["git", "-C", root, "archive", "HEAD"], check=True,
                             capture_output=True).stdout
    subprocess.run(["tar", "-x", "-C", target], input=archive, check=True)

    # Some test recipes expect the build folder to exist
    os.makedirs(os.path.join(target, "build"))


def apply(tree, row):
    """Changes the line of the row, or the one line that still holds its text."""
    path = os.path.join(tree, row["file"])
    lines = open(path).read().split("\n")
    number = int(row["line"])

    def matches(text):
        return text.strip().split("//")[0].rstrip() == row["old"]

    if not (number <= len(lines) and matches(lines[number - 1])):
        found = [index + 1 for index, text in enumerate(lines) if matches(text)]
        if len(found) != 1:
            return None
        number = found[0]
    text = lines[number - 1]
    lines[number - 1] = text.replace(row["old"], row["new"], 1)
    open(path, "w").write("\n".join(lines))
    return number


def run_tests(tree, tests, log_dir, timeout):
    """First failing test, or None when every test passes."""
    environment = dict(os.environ)
    # Mutant copies share most of their generated C++, so the compiler cache
    # saves the bulk of every build after the unmutated one.
    if shutil.which("ccache"):
        environment["OBJCACHE"] = "ccache"
        environment["CCACHE_DIR"] = os.path.join(os.path.dirname(tree), "ccache")
        environment["CCACHE_BASEDIR"] = os.path.dirname(tree)
        environment["CCACHE_NOHASHDIR"] = "1"
    for test in tests:
        log = os.path.join(log_dir, f"{test}.log")
        start = time.time()
        with open(log, "w") as out:
            try:
                result = subprocess.run(
                    ["make", "-C", tree, "--no-print-directory", f"BUILD={tree}/build",
                     "JOBS=1", f"test-{test}"],
                    stdout=out, stderr=subprocess.STDOUT, timeout=timeout, env=environment)
                code = result.returncode
            except subprocess.TimeoutExpired:
                return ("timeout", test, time.time() - start)
        if code != 0:
            if BUILD_ERROR.search(open(log, errors="replace").read()):
                return ("build", test, time.time() - start)
            return ("fail", test, time.time() - start)
    return None


def baseline(root, work, unit, timeout):
    tree = os.path.join(work, f"base_{unit}")
    copy_tree(root, tree)
    logs = os.path.join(work, "logs", f"base_{unit}")
    os.makedirs(logs, exist_ok=True)
    start = time.time()
    failure = run_tests(tree, UNITS[unit]["tests"], logs, timeout)
    shutil.rmtree(tree, ignore_errors=True)
    return unit, failure, time.time() - start


def mutant(root, work, row, timeout):
    tree = os.path.join(work, row["id"])
    copy_tree(root, tree)
    logs = os.path.join(work, "logs", row["id"])
    os.makedirs(logs, exist_ok=True)
    start = time.time()
    line = apply(tree, row)
    if line is None:
        outcome = ("stale", "", 0.0)
    else:
        failure = run_tests(tree, row["tests"].split(","), logs, timeout)
        outcome = failure if failure else ("survived", "", 0.0)
    shutil.rmtree(tree, ignore_errors=True)
    return row, outcome, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--table", required=True)
    parser.add_argument("--survivors", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--units", nargs="*")
    parser.add_argument("--ids", nargs="*")
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    for tool in ("make", "git", "verilator"):
        if not shutil.which(tool):
            sys.exit(f"mutants: {tool} not found")
    rows = read_table(args.table)
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    units = args.units or sorted({row["unit"] for row in rows})
    survivors = read_survivors(args.survivors)
    os.makedirs(args.work, exist_ok=True)
    started = time.time()

    # Unmutated tests first
    # A unit whose own tests fail has no meaningful mutants, so it is left out.
    passing = []
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for unit, failure, seconds in pool.map(
                lambda unit: baseline(args.root, args.work, unit, args.timeout), units):
            if failure:
                print(f"unit {unit}: {failure[1]} fails without a mutant ({failure[0]}),"
                      f" its mutants are not run")
            else:
                print(f"unit {unit}: tests pass ({seconds:.0f} s)")
                passing.append(unit)

    # Mutants
    chosen = [row for row in rows if row["unit"] in passing]
    results = []
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for row, (status, test, _), seconds in pool.map(
                lambda row: mutant(args.root, args.work, row, args.timeout), chosen):
            label = {"fail": f"killed by {test}", "build": "does not build",
                     "timeout": f"time-out in {test}", "stale": "text not found in the RTL",
                     "survived": "survived"}[status]
            if status == "survived" and row["id"] in survivors:
                label += f" (listed: {survivors[row['id']]})"
            print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} "
                  f"{row['operator']}: {label} ({seconds:.0f} s)", flush=True)
            results.append((row, status, test, seconds))

    with open(os.path.join(args.work, "results.tsv"), "w") as out:
        for row, status, test, seconds in results:
            out.write(f"{row['id']}\t{row['unit']}\t{status}\t{test}\t{seconds:.0f}\n")

    killed = sum(1 for _, status, _, _ in results if status == "fail")
    unlisted = [row["id"] for row, status, _, _ in results
                if status == "survived" and row["id"] not in survivors]
    print(f"{killed} of {len(results)} mutants killed, {len(unlisted)} unlisted survivors,"
          f" {time.time() - started:.0f} s")
    if unlisted:
        print("unlisted survivors: " + " ".join(unlisted))
    if not passing:
        sys.exit("mutants: no unit passes its own tests")
    sys.exit(1 if unlisted else 0)


if __name__ == "__main__":
    main()
