#!/usr/bin/env python3
"""Runs each planted bug of planted.tsv on a copy of the tree."""
import os
import subprocess
import sys
import tempfile

root = os.path.abspath(sys.argv[1])
table = os.path.join(root, "dv/link/planted.tsv")
build = os.path.abspath(sys.argv[2])
jobs = sys.argv[3] if len(sys.argv) > 3 else "3"
only = {int(n) for n in sys.argv[4].split(",")} if len(sys.argv) > 4 and sys.argv[4] else None


def run_test(tree, test, build_dir):
    command = ["make", "-C", tree, f"BUILD={build_dir}", f"SIM_DIR={build_dir}/obj_dir", f"JOBS={jobs}",
               f"test-{test}"]
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    last = [line for line in result.stdout.splitlines() if line.startswith(("PASS", "FAIL"))]
    return result.returncode == 0 and last and last[-1].startswith("PASS"), (last[-1] if last else "no result")


rows = []
with open(table) as lines:
    for line in lines:
        if line.startswith("#") or not line.strip():
            continue
        fields = line.rstrip("\n").split("\t")
        if len(fields) != 6:
            sys.exit(f"FAIL link-planted: bad row in planted.tsv: {line.strip()}")
        rows.append(fields)

failures = 0
for index, (test, path, number, old, new, case) in enumerate(rows):
    if only and index + 1 not in only:
        continue
    passed, text = run_test(root, test, os.path.join(build, "real"))
    if not passed:
        print(f"FAIL row {index + 1} ({case}): {test} fails on the real tree: {text}")
        failures += 1
        continue
    with tempfile.TemporaryDirectory(prefix="aln_planted_") as copy:
        subprocess.run(["rsync", "-a", "--exclude", "build", "--exclude", ".git", root + "/", copy + "/"], check=True)
        target = os.path.join(copy, path)
        with open(target) as source:
            text_lines = source.read().split("\n")
        line_index = int(number) - 1
        if line_index >= len(text_lines) or text_lines[line_index] != old:
            print(f"FAIL row {index + 1} ({case}): {path} line {number} no longer reads '{old}'")
            failures += 1
            continue
        text_lines[line_index] = new
        with open(target, "w") as source:
            source.write("\n".join(text_lines))
        passed, text = run_test(copy, test, os.path.join(copy, "build"))
        if passed:
            print(f"FAIL row {index + 1} ({case}): {test} passes with the planted bug")
            failures += 1
        else:
            print(f"PASS row {index + 1} ({case}): {test} catches {path}:{number} ({text})")

count = len(only) if only else len(rows)
print(f"{'FAIL' if failures else 'PASS'} link-planted: {count - failures} of {count} rows")
sys.exit(1 if failures else 0)
