#!/usr/bin/env bash
# Builds aln_sim with line coverage, runs the named top-level tests and merges their counts
set -uo pipefail
work=$1
jobs=$2
shift 2
root=$(cd "$(dirname "$0")/../.." && pwd)
[ $# -gt 0 ] || { echo "coverage: no test given" >&2; exit 1; }
for tool in verilator verilator_coverage python3; do
  command -v "$tool" > /dev/null || { echo "coverage: $tool not found" >&2; exit 1; }
done

# Instrumented harness
# The instrumented model lives in its own folder, so the plain aln_sim of the
# other targets is never replaced by a slower one.
sim_dir=$work/obj_dir
sim_vflags="-fno-inline --coverage-line"
mkdir -p "$work/dat" "$work/logs"
rm -f "$work"/dat/*.dat "$work"/logs/*.result
make -C "$root" --no-print-directory BUILD="$work" SIM_DIR="$sim_dir" SIM_VFLAGS="$sim_vflags" \
  JOBS="$jobs" sim || { echo "coverage: aln_sim did not build" >&2; exit 1; }

# Runs
# The runs never rebuild the harness, so an edit made meanwhile cannot start
# parallel builds into one folder.
run_one() {
  local name=$1
  if ALN_COVERAGE_FILE="$work/dat/$name.dat" make -C "$root" --no-print-directory BUILD="$work" \
    SIM_DIR="$sim_dir" SIM_VFLAGS="$sim_vflags" -o "$sim_dir/aln_sim" "test-$name" \
    > "$work/logs/$name.log" 2>&1; then
    echo PASS > "$work/logs/$name.result"
  else
    echo FAIL > "$work/logs/$name.result"
  fi
}
export -f run_one
export root work sim_dir sim_vflags
printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'run_one "$1"' _ {}

# Every run must pass and leave its counts
# A test listed as a known issue may fail, as in make test, but its counts
# must still be there.
status=0
known="$root/dv/tests/known_issues.txt"
for name in "$@"; do
  result=$(cat "$work/logs/$name.result" 2> /dev/null || echo MISSING)
  if [ "$result" = FAIL ] && grep -q "^$name " "$known"; then
    echo "coverage: $name fails, listed in known_issues.txt"
  elif [ "$result" != PASS ]; then
    echo "coverage: $name $result (log $work/logs/$name.log)"
    status=1
  fi
  if [ ! -s "$work/dat/$name.dat" ]; then
    echo "coverage: $name wrote no coverage data"
    status=1
  fi
done

# Merge and report
ls "$work"/dat/*.dat > /dev/null 2>&1 || { echo "coverage: no data to merge" >&2; exit 1; }
verilator_coverage --write "$work/merged.dat" "$work"/dat/*.dat || exit 1
verilator_coverage --write-info "$work/merged.info" "$work/merged.dat" || exit 1
rm -rf "$work/annotated"
verilator_coverage --annotate "$work/annotated" --annotate-min 1 "$work/merged.dat" > /dev/null || exit 1
python3 "$root/dv/coverage/summary.py" "$work/merged.info" "$root/rtl/aln_full.f" "$root" |
  tee "$work/summary.txt"
[ "${PIPESTATUS[0]}" -eq 0 ] || status=1
exit $status
