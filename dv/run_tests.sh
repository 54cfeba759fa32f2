#!/usr/bin/env bash
# Runs each named test through its make target and prints one line per test.
# A test listed in dv/tests/known_issues.txt may fail without failing the run;
# it is still run and reported.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
logs="$root/build/logs"
mkdir -p "$logs"
known="$root/dv/tests/known_issues.txt"
passed=0
failed=0
known_failed=0
unexpected_pass=()
failures=()
for name in "$@"; do
  start=$(date +%s)
  if make -C "$root" --no-print-directory "test-$name" > "$logs/$name.log" 2>&1; then
    status=PASS
  else
    status=FAIL
  fi
  secs=$(( $(date +%s) - start ))
  listed=no
  if [ -f "$known" ] && grep -qE "^$name([[:space:]]|$)" "$known"; then
    listed=yes
  fi
  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
    [ "$listed" = yes ] && unexpected_pass+=("$name")
    echo "PASS  $name (${secs}s)"
  elif [ "$listed" = yes ]; then
    known_failed=$((known_failed + 1))
    echo "KNOWN $name (${secs}s) fails as listed in dv/tests/known_issues.txt"
  else
    failed=$((failed + 1))
    failures+=("$name")
    echo "FAIL  $name (${secs}s), log build/logs/$name.log"
    tail -n 20 "$logs/$name.log" | sed 's/^/      /'
  fi
done
for name in "${unexpected_pass[@]+"${unexpected_pass[@]}"}"; do
  echo "note: $name passes but is listed as a known issue"
done
echo "known issues failing: $known_failed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ $((passed + known_failed)) -gt 0 ]
