#!/usr/bin/env bash
# Builds what the named tests need, runs them in parallel and counts the results.
# A test listed in dv/tests/known_issues.txt may fail without failing the run;
# it is still run and reported.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
logs="$root/build/logs"
results="$root/build/results"
mkdir -p "$logs" "$results"
known="$root/dv/tests/known_issues.txt"
jobs=${TEST_JOBS:-$(nproc)}

# Binaries first, in one make run, so that tests sharing a binary never
# build it twice at the same time.
targets=()
for name in "$@"; do
  targets+=("test-$name")
  rm -f "$results/$name"
done
mapfile -t prerequisites < <(
  make -C "$root" --no-print-directory -pn "${targets[@]}" 2> /dev/null |
    awk -v wanted=" ${targets[*]} " '
      /^test-[A-Za-z0-9_]+:/ && $0 !~ /:=/ && $0 !~ /::/ {
        name = substr($1, 1, length($1) - 1)
        if (index(wanted, " " name " ") == 0) next
        for (i = 2; i <= NF; i++) if ($i !~ /^\|/) print $i
      }' | sort -u
)
if [ "${#prerequisites[@]}" -gt 0 ]; then
  echo "building ${#prerequisites[@]} test binaries with $jobs jobs"
  if ! make -C "$root" --no-print-directory -j "$jobs" -k "${prerequisites[@]}" \
    > "$logs/build.log" 2>&1; then
    echo "some test binaries did not build (build/logs/build.log); their tests fail below"
  fi
fi

run_one() {
  local name=$1
  local start
  start=$(date +%s)
  if make -C "$root" --no-print-directory "test-$name" > "$logs/$name.log" 2>&1; then
    echo "PASS $(($(date +%s) - start))" > "$results/$name"
  else
    echo "FAIL $(($(date +%s) - start))" > "$results/$name"
  fi
}
export -f run_one
export root logs results
printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'run_one "$1"' _ {}

passed=0
failed=0
known_failed=0
unexpected_pass=()
for name in "$@"; do
  read -r status secs < "$results/$name" 2> /dev/null || {
    status=FAIL
    secs=0
  }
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
