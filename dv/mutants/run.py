#!/usr/bin/env python3
"""Applies each mutant of the table to a copy of the tree and runs its unit's tests."""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from units import UNITS  # noqa: E402

ANCHOR = "# lines as of commit "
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


def anchor_of(table):
    """Commit whose RTL the row lines refer to."""
    for line in open(table):
        if line.startswith(ANCHOR):
            return line[len(ANCHOR):].strip()
    return subprocess.run(["git", "log", "-1", "--format=%H", "--", table], capture_output=True,
                          text=True).stdout.strip()


def read_survivors(path):
    survivors = {}
    if os.path.exists(path):
        for line in open(path):
            if line.strip() and not line.startswith("#"):
                name, _, reason = line.rstrip("\n").partition(" ")
                survivors[name] = reason.strip()
    return survivors


def copy_tree(root, target, commit):
    if os.path.exists(target):
        shutil.rmtree(target)
    os.makedirs(target)
    archive = subprocess.run(["git", "-C", root, "archive", commit], check=True,
                             capture_output=True).stdout
    subprocess.run(["tar", "-x", "-C", target], input=archive, check=True)

    # Some test recipes expect the build folder to exist
    os.makedirs(os.path.join(target, "build"))


def normal(text):
    """Code of a line without its comment, with runs of blanks made one."""
    return " ".join(text.split("//")[0].split())


def shifted(root, base, commit, path, number):
    """Where line number of path at base sits at commit, from the diff.

    None when the line itself was changed or removed.
    """
    if not base or base == commit:
        return number
    diff = subprocess.run(["git", "-C", root, "diff", "-U0", base, commit, "--", path],
                          capture_output=True, text=True).stdout
    offset = 0
    for match in re.finditer(r"^@@ -(\d+)(?:,(\d+))? \+\d+(?:,(\d+))? @@", diff, re.M):
        start = int(match.group(1))
        removed = int(match.group(2) or 1) if match.group(2) != "0" else 0
        added = int(match.group(3) or 1) if match.group(3) != "0" else 0
        last = start + removed - 1
        if removed and start <= number <= last:
            return None
        if (removed and last < number) or (not removed and start < number):
            offset += added - removed
    return number + offset


def locate(lines, row, hint=None):
    """Line that holds the row's old text: the drawn one, the one the diff
    moved it to, or else the occurrence nearest to either when no other is as
    near. None when the text is gone. Blanks do not count, because Verible may
    realign a line."""
    target = normal(row["old"])
    guesses = [int(row["line"])] + ([hint] if hint else [])
    for number in guesses:
        if number <= len(lines) and normal(lines[number - 1]) == target:
            return number
    found = [index + 1 for index, text in enumerate(lines) if normal(text) == target]
    if not found:
        return None
    near = guesses[-1]
    found.sort(key=lambda line: abs(line - near))
    if len(found) > 1 and abs(found[0] - near) == abs(found[1] - near):
        return None
    return found[0]


def mutate(text, row):
    """The line with the row's change, whatever its blanks."""
    if row["old"] in text:
        return text.replace(row["old"], row["new"], 1)
    code = normal(text)
    indent = text[:len(text) - len(text.lstrip())]
    return indent + code.replace(normal(row["old"]), normal(row["new"]), 1)


def apply(tree, row, hint):
    """Changes the line of the row, or the line its text moved to."""
    path = os.path.join(tree, row["file"])
    lines = open(path).read().split("\n")
    number = locate(lines, row, hint)
    if number is None:
        return None
    lines[number - 1] = mutate(lines[number - 1], row)
    open(path, "w").write("\n".join(lines))
    return number


def timed(command, log, timeout, environment, cwd=None):
    """Exit code (None on time-out) and CPU seconds of a command and its children."""
    with open(log, "w") as out:
        process = subprocess.Popen(command, stdout=out, stderr=subprocess.STDOUT, cwd=cwd,
                                   env=environment, start_new_session=True)
        expired = threading.Event()

        def stop():
            expired.set()
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass

        timer = threading.Timer(timeout, stop)
        timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(status)
    # A killed make can leave compilers behind in its process group
    if expired.is_set():
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
        return None, usage.ru_utime + usage.ru_stime
    return process.returncode, usage.ru_utime + usage.ru_stime


def run_tests(tree, tests, log_dir, timeout):
    """First failing test, or None when every test passes, and the CPU seconds spent."""
    environment = dict(os.environ)
    # Mutant copies share most of their generated C++, so the compiler cache
    # saves much of every build after the first of a unit. A cache named by
    # the caller (the CI run shares one) is kept.
    if shutil.which("ccache"):
        environment["OBJCACHE"] = "ccache"
        environment.setdefault("CCACHE_DIR", os.path.join(os.path.dirname(tree), "ccache"))
        environment["CCACHE_BASEDIR"] = os.path.dirname(tree)
        environment["CCACHE_NOHASHDIR"] = "1"
    cpu = 0.0
    for test in tests:
        log = os.path.join(log_dir, f"{test}.log")
        code, seconds = timed(["make", "-C", tree, "--no-print-directory", f"BUILD={tree}/build",
                               "JOBS=1", "OUTPUT_GROUPS=0", f"test-{test}"], log, timeout,
                              environment)
        cpu += seconds
        if code is None:
            return ("timeout", test), cpu
        if code != 0:
            if BUILD_ERROR.search(open(log, errors="replace").read()):
                return ("build", test), cpu
            return ("fail", test), cpu
    return None, cpu


def baseline(root, work, unit, timeout, commit):
    tree = os.path.join(work, f"base_{unit}")
    copy_tree(root, tree, commit)
    logs = os.path.join(work, "logs", f"base_{unit}")
    os.makedirs(logs, exist_ok=True)
    start = time.time()
    failure, cpu = run_tests(tree, UNITS[unit]["tests"], logs, timeout)
    shutil.rmtree(tree, ignore_errors=True)
    return unit, failure, time.time() - start, cpu


def same_commit(folder, commit):
    try:
        lines = open(os.path.join(folder, "COMMIT")).read().split()
    except OSError:
        return False
    return lines == [commit]


def recorded(folder, unit):
    """First test of the unit that did not pass in a finished test run, or None."""
    for test in UNITS[unit]["tests"]:
        try:
            status = open(os.path.join(folder, test)).read().split()[0]
        except (OSError, IndexError):
            return ("missing", test)
        if status != "PASS":
            return ("fail", test)
    return None


def mutant(root, work, row, timeout, commit, base):
    tree = os.path.join(work, row["id"])
    copy_tree(root, tree, commit)
    logs = os.path.join(work, "logs", row["id"])
    os.makedirs(logs, exist_ok=True)
    start = time.time()
    cpu = 0.0
    line = apply(tree, row, shifted(root, base, commit, row["file"], int(row["line"])))
    if line is None:
        status, test = "stale", ""
    else:
        if line != int(row["line"]):
            print(f"{row['id']}: old text found at line {line}, drawn at {row['line']}", flush=True)
        failure, cpu = run_tests(tree, row["tests"].split(","), logs, timeout)
        status, test = failure if failure else ("survived", "")
    shutil.rmtree(tree, ignore_errors=True)
    return row, status, test, time.time() - start, cpu


KNOWN_KINDS = ("test", "eqy", "mutant", "none")


def known_issues(root):
    """Kind and expected failure lines of every entry of the known-issue list,
    by name. A line that does not parse stops the run."""
    path = os.path.join(root, "dv/tests/known_issues.txt")
    entries = {}
    reasons = {}
    name = None
    for number, line in enumerate(open(path), 1):
        words = line.split()
        where = f"{path}:{number}"
        if not words or line.startswith("#"):
            continue
        if not line[0].isspace():
            if len(words) != 2 or words[1] not in KNOWN_KINDS:
                sys.exit(f"{where}: expected a name and its kind ({', '.join(KNOWN_KINDS)})")
            name = words[0]
            if name in entries:
                sys.exit(f"{where}: {name} listed twice")
            entries[name] = (words[1], [])
            reasons[name] = 0
        elif name is None:
            sys.exit(f"{where}: an indented line outside an entry")
        elif words[0] == "expect" and len(words) > 1:
            if entries[name][0] == "none":
                sys.exit(f"{where}: an entry of kind none expects nothing")
            entries[name][1].append(line.strip()[len("expect"):].strip())
        elif words[0] == "reason" and len(words) > 1:
            reasons[name] += 1
        else:
            sys.exit(f"{where}: expected an expect or reason line")
    for name, (kind, expected) in entries.items():
        if reasons[name] != 1:
            sys.exit(f"{path}: {name} needs exactly one reason line")
        if kind != "none" and not expected:
            sys.exit(f"{path}: {name} needs an expect line")
    return entries


def fails_as_listed(known, name, kind, outcome):
    """Whether the entry name of this kind expects exactly this outcome."""
    return known.get(name, (None, []))[0] == kind and known[name][1] == [outcome]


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
    parser.add_argument("--skip-equivalent", action="store_true",
                        help="leave the rows that survivors.txt lists as equivalent to eqy")
    parser.add_argument("--baseline-results", metavar="DIR",
                        help="take the unmutated outcome of each test from a test run's"
                             " results folder of the same commit instead of running it again")
    args = parser.parse_args()
    args.work = os.path.abspath(args.work)

    for tool in ("make", "git", "verilator"):
        if not shutil.which(tool):
            sys.exit(f"mutants: {tool} not found")
    rows = read_table(args.table)
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    units = args.units or sorted({row["unit"] for row in rows})
    survivors = read_survivors(args.survivors)
    if args.skip_equivalent:
        rows = [row for row in rows
                if not survivors.get(row["id"], "").startswith("equivalent")]
    os.makedirs(args.work, exist_ok=True)
    started = time.time()

    # Every copy is taken from one commit, so that work landing meanwhile does
    # not split the run.
    commit = subprocess.run(["git", "-C", args.root, "rev-parse", "HEAD"], check=True,
                            capture_output=True, text=True).stdout.strip()
    print(f"commit {commit}", flush=True)

    base = anchor_of(args.table)

    # Unmutated tests first
    # A unit whose own tests fail has no meaningful mutants, so it is left out.
    passing = []
    if args.baseline_results and not same_commit(args.baseline_results, commit):
        print(f"{args.baseline_results} is not a test run of {commit[:10]} with a clean tree,"
              f" so the unmutated tests run here")
        args.baseline_results = None
    if args.baseline_results:
        outcomes = [(unit, recorded(args.baseline_results, unit), 0.0, 0.0) for unit in units]
    else:
        with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
            outcomes = list(pool.map(
                lambda unit: baseline(args.root, args.work, unit, args.timeout, commit), units))
    baseline_cpu = sum(cpu for _, _, _, cpu in outcomes)
    for unit, failure, seconds, cpu in outcomes:
        if failure:
            print(f"unit {unit}: {failure[1]} fails without a mutant ({failure[0]}),"
                  f" its mutants are not run")
        elif args.baseline_results:
            print(f"unit {unit}: tests passed in {args.baseline_results}")
            passing.append(unit)
        else:
            print(f"unit {unit}: tests pass ({seconds:.0f} s, {cpu:.0f} CPU s)")
            passing.append(unit)

    # Mutants, the units with the costliest builds first so that the run
    # does not end on one long build
    chosen = [row for row in rows if row["unit"] in passing]
    chosen.sort(key=lambda row: -UNITS[row["unit"]].get("weight", 1))
    results = []
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for row, status, test, seconds, cpu in pool.map(
                lambda row: mutant(args.root, args.work, row, args.timeout, commit, base),
                chosen):
            label = {"fail": f"killed by {test}", "build": "does not build",
                     "timeout": f"time-out in {test}", "stale": "text not found in the RTL",
                     "survived": "survived"}[status]
            if status == "survived" and row["id"] in survivors:
                label += f" (listed: {survivors[row['id']]})"
            print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} "
                  f"{row['operator']}: {label} ({seconds:.0f} s, {cpu:.0f} CPU s)", flush=True)
            results.append((row, status, test, seconds, cpu))

    with open(os.path.join(args.work, "results.tsv"), "w") as out:
        out.write(f"# commit {commit}\n")
        for row, status, test, seconds, cpu in results:
            out.write(f"{row['id']}\t{row['unit']}\t{status}\t{test}\t{seconds:.0f}\t{cpu:.0f}\n")

    # CPU time per unit, for sizing the CI run
    per_unit = {}
    for row, _, _, _, cpu in results:
        count, total = per_unit.get(row["unit"], (0, 0.0))
        per_unit[row["unit"]] = (count + 1, total + cpu)
    for unit, (count, total) in sorted(per_unit.items(), key=lambda item: -item[1][1]):
        print(f"unit {unit}: {count} rows, {total:.0f} CPU s")
    mutant_cpu = sum(cpu for _, _, _, _, cpu in results)
    print(f"CPU time: {baseline_cpu + mutant_cpu:.0f} s ({baseline_cpu:.0f} s of unmutated tests)")

    killed = [row["id"] for row, status, _, _, _ in results if status == "fail"]
    survived = [row["id"] for row, status, _, _, _ in results if status == "survived"]
    undecided = [row["id"] for row, status, _, _, _ in results
                 if status in ("stale", "build", "timeout")]

    # A survivor still waiting for its test stands in the known-issue list as
    # mut_<id>; it is reported and does not fail the run.
    known = known_issues(args.root)
    waived = [name for name in survived if survivors.get(name, "").startswith("waived")]
    equivalent = [name for name in survived if survivors.get(name, "").startswith("equivalent")]
    listed = [name for name in survived if name not in waived + equivalent
              and fails_as_listed(known, f"mut_{name}", "mutant", "survived")]
    unlisted = [name for name in survived if name not in waived + equivalent + listed]
    for name in listed:
        print(f"{name}: survived, listed as mut_{name} in dv/tests/known_issues.txt")
    for name in killed:
        if name in survivors or f"mut_{name}" in known:
            print(f"note: {name} is killed but still listed as a survivor")
    print(f"{len(killed)} of {len(results)} mutants killed, {len(waived)} waived,"
          f" {len(equivalent)} listed as equivalent, {len(listed)} surviving as known issues,"
          f" {len(unlisted)} unlisted survivors, {len(undecided)} not decided,"
          f" {time.time() - started:.0f} s")
    if unlisted:
        print("unlisted survivors: " + " ".join(unlisted))

    # A row that cannot run is a failure until the table is re-anchored or
    # the row leaves it with its reason (draw.py --reanchor, --retire).
    if undecided:
        print("not decided (stale, does not build or time-out): " + " ".join(undecided))
    if not passing or len(passing) < len(units):
        sys.exit("mutants: a unit fails its own tests")
    sys.exit(1 if unlisted or undecided else 0)


if __name__ == "__main__":
    main()
