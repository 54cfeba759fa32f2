#!/usr/bin/env python3
"""Runs each proof of planted.tsv on a copy of the RTL with its planted bug."""
import os
import shutil
import subprocess
import sys

root = os.path.abspath(sys.argv[1])
build = os.path.abspath(sys.argv[2])
timeout = int(sys.argv[3]) if len(sys.argv) > 3 else 600
only = set(sys.argv[4].split()) if len(sys.argv) > 4 and sys.argv[4].strip() else None

rows = []
with open(os.path.join(root, "dv/formal/planted.tsv")) as table:
    for line in table:
        if line.startswith("#") or not line.strip():
            continue
        fields = line.rstrip("\n").split("\t")
        if len(fields) != 4:
            sys.exit(f"FAIL formal-planted: bad row in planted.tsv: {line.strip()}")
        rows.append(fields)

failures = 0
for proof, path, old, new in rows:
    if only and proof not in only:
        continue
    copy = os.path.join(build, proof)
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(os.path.join(root, "rtl"), os.path.join(copy, "rtl"))
    shutil.copytree(os.path.join(root, "dv/formal"), os.path.join(copy, "dv/formal"))
    target = os.path.join(copy, path)
    with open(target) as source:
        lines = source.read().split("\n")
    hits = [index for index, text in enumerate(lines) if text == old]
    if len(hits) != 1:
        print(f"FAIL {proof}: {path} holds '{old.strip()}' {len(hits)} times, not once")
        failures += 1
        continue
    lines[hits[0]] = new
    with open(target, "w") as source:
        source.write("\n".join(lines))
    log = os.path.join(build, f"{proof}.log")
    with open(log, "w") as output:
        try:
            subprocess.run(["sby", "-f", "-d", os.path.join(copy, "work"), f"{proof}.sby"],
                           cwd=os.path.join(copy, "dv/formal"), stdout=output,
                           stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            pass
    with open(log) as output:
        text = output.read()
    failed = [line.split("summary:")[1].strip() for line in text.splitlines()
              if "summary:" in line and "failed assertion" in line]
    if "DONE (FAIL" in text and failed:
        print(f"PASS {proof}: {path}:{hits[0] + 1} planted, {failed[0]}")
    else:
        print(f"FAIL {proof}: no counterexample with the planted bug, log in {log}")
        failures += 1

sys.exit(1 if failures else 0)
