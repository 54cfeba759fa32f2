#!/usr/bin/env python3
"""Proves listed survivors equivalent to the RTL with eqy, one config per mutant."""

import argparse
import glob
import os
import shutil
import signal
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run import (anchor_of, apply, copy_tree, fails_as_listed, known_issues,  # noqa: E402
                 read_survivors, read_table, shifted, timed)

WAIVERS_ALLOWED = 2


def stop_leftovers(folder):
    """Kills what a stopped proof left running in its folder.

    eqy starts its partitions from make in sessions of their own, so killing
    the process group of eqy leaves them running.
    """
    marker = os.path.abspath(folder).encode()
    for entry in os.listdir("/proc"):
        if not entry.isdigit() or int(entry) == os.getpid():
            continue
        try:
            with open(f"/proc/{entry}/cmdline", "rb") as cmdline:
                words = cmdline.read()
            cwd = os.readlink(f"/proc/{entry}/cwd").encode()
        except OSError:
            continue
        if marker in words or cwd.startswith(marker):
            try:
                os.kill(int(entry), signal.SIGKILL)
            except ProcessLookupError:
                pass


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
    args.work = os.path.abspath(args.work)

    for tool in ("eqy", "yosys", "git"):
        if not shutil.which(tool):
            sys.exit(f"mutants-eqy: {tool} not found")
    configs = sorted(glob.glob(os.path.join(args.root, "dv/mutants/eqy/m*.eqy")))
    known = known_issues(args.root)
    rows = {row["id"]: row for row in read_table(args.table)}
    failed = []
    outcomes = {}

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
            outcomes[name] = ("no_config", 0.0, 0.0)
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
    started = time.time()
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
            outcomes[name] = ("stale", 0.0, 0.0)
            continue
        text = open(config).read().replace("@ROOT@", os.path.join(folder, "gold"))
        text = text.replace("@GATE@", os.path.join(folder, "gate"))
        job = os.path.join(folder, f"{name}.eqy")
        open(job, "w").write(text)
        log = os.path.join(folder, "eqy.log")
        # A proof listed as a known issue still runs, with a short limit
        limit = args.known_timeout if known.get(f"eqy_{name}", ("",))[0] == "eqy" else args.timeout
        start = time.time()
        code, cpu = timed(["eqy", "-f", "-j", str(args.jobs), "-d", os.path.join(folder, "run"),
                           job], log, limit, None, cwd=folder)
        seconds = time.time() - start
        if code is None:
            stop_leftovers(folder)
            print(f"{name}: no result within {limit} s ({cpu:.0f} CPU s)")
            failed.append(name)
            outcomes[name] = ("timeout", seconds, cpu)
        elif "DONE (PASS" in open(log, errors="replace").read():
            print(f"{name}: equivalent ({row['file']}:{line}, {seconds:.0f} s, {cpu:.0f} CPU s)")
            outcomes[name] = ("proved", seconds, cpu)
        else:
            print(f"{name}: not proved, log {log}")
            failed.append(name)
            outcomes[name] = ("failed", seconds, cpu)
    with open(os.path.join(args.work, "results.tsv"), "w") as out:
        out.write(f"# commit {commit}\n")
        for name, (status, seconds, cpu) in sorted(outcomes.items()):
            out.write(f"{name}\t{status}\t{seconds:.0f}\t{cpu:.0f}\n")
    print(f"eqy: {sum(1 for status, _, _ in outcomes.values() if status == 'proved')} proved,"
          f" {time.time() - started:.0f} s, {sum(cpu for _, _, cpu in outcomes.values()):.0f} CPU s")
    listed = [name for name in failed
              if fails_as_listed(known, f"eqy_{name}", "eqy", outcomes.get(name, ("",))[0])]
    for name in listed:
        print(f"{name}: {outcomes[name][0]}, as listed for eqy_{name}"
              f" in dv/tests/known_issues.txt")
    for name in failed:
        if name not in listed and f"eqy_{name}" in known:
            print(f"{name}: {outcomes.get(name, ('not run',))[0]}, but eqy_{name} in"
                  f" dv/tests/known_issues.txt expects {' '.join(known[f'eqy_{name}'][1])}")
    failed = [name for name in failed if name not in listed]
    if failed:
        sys.exit("mutants-eqy: not proved: " + " ".join(failed))


if __name__ == "__main__":
    main()
