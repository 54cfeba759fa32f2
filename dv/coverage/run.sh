#!/usr/bin/env bash
# Merges the coverage data of an instrumented test run and checks the figures
set -uo pipefail
work=$1
no_rtl=" $2 "
shift 2
root=$(cd "$(dirname "$0")/../.." && pwd)
for tool in verilator_coverage python3; do
  command -v "$tool" > /dev/null || { echo "coverage: $tool not found" >&2; exit 1; }
done

# Every test that passed must have left its counts. A failing test (a known
# issue, or the run has already failed) may stop before it writes them.
status=0
data=()
for name in "$@"; do
  result=$(cut -d' ' -f1 "$work/results/$name" 2> /dev/null || echo MISSING)
  files=("$work/dat/$name"/*.dat)
  if [ -f "${files[0]}" ]; then
    data+=("${files[@]}")
  elif [ "$result" = PASS ] && [[ "$no_rtl" != *" $name "* ]]; then
    echo "coverage: $name passed but wrote no coverage data"
    status=1
  elif [ "$result" = MISSING ]; then
    echo "coverage: $name has no result in $work/results, run make coverage"
    status=1
  fi
done
[ "${#data[@]}" -gt 0 ] || { echo "coverage: no data to merge" >&2; exit 1; }

# Merge and report
verilator_coverage --write "$work/merged.dat" "${data[@]}" || exit 1
verilator_coverage --write-info "$work/merged.info" "$work/merged.dat" || exit 1
rm -rf "$work/annotated"
verilator_coverage --annotate "$work/annotated" --annotate-min 1 "$work/merged.dat" > /dev/null ||
  exit 1
python3 "$root/dv/coverage/report.py" --info "$work/merged.info" --data "$work/merged.dat" \
  --filelist "$root/rtl/aln_full.f" --exclusions "$root/dv/coverage/exclusions.tsv" \
  --root "$root" --tests "$work/dat" | tee "$work/summary.txt"
[ "${PIPESTATUS[0]}" -eq 0 ] || status=1
exit $status
