#!/usr/bin/env bash
# Builds what the named tests need, runs them in parallel and counts the results.
# A test listed in dv/tests/known_issues.txt fails the run unless its log
# shows exactly the failure lines listed for it.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD:-$root/build}
coverage=${COVERAGE:-0}
logs="$build/logs"
results="$build/results"
mkdir -p "$logs" "$results"
known="$root/dv/tests/known_issues.txt"
jobs=${TEST_JOBS:-$(nproc)}

# Expected failure lines of the listed tests, each after its name and a tab.
# Only entries run by this runner (kind test) can excuse a failure here.
expected_list="$results/known_failures"
awk '
  function bad(text) {
    printf "%s:%d: %s\n", FILENAME, FNR, text > "/dev/stderr"
    failed = 1
  }
  function finish() {
    if (name != "" && reasons != 1) bad(name ": needs exactly one reason line")
    if (name != "" && kind != "none" && expects == 0) bad(name ": needs an expect line")
    name = ""
  }
  /^#/ || /^[[:space:]]*$/ { next }
  /^[^[:space:]]/ {
    finish()
    if (NF != 2 || $2 !~ /^(test|eqy|mutant|none)$/) {
      bad("expected a name and its kind (test, eqy, mutant or none)")
      next
    }
    if ($1 in seen) bad($1 ": listed twice")
    seen[$1] = 1
    name = $1
    kind = $2
    expects = 0
    reasons = 0
    next
  }
  name == "" { bad("an indented line outside an entry"); next }
  $1 == "expect" && NF > 1 {
    if (kind == "none") bad(name ": an entry of kind none expects nothing")
    expects++
    text = $0
    sub(/^[[:space:]]+expect[[:space:]]+/, "", text)
    sub(/[[:space:]]+$/, "", text)
    if (kind == "test") print name "\t" text
    next
  }
  $1 == "reason" && NF > 1 { reasons++; next }
  { bad("expected an expect or reason line") }
  END { finish(); exit failed }
' "$known" > "$expected_list" || {
  echo "dv/tests/known_issues.txt cannot be read as a list of known issues"
  exit 1
}

# Failure lines of a log: verdicts, scoreboard errors, simulator errors and
# assertions, crashes and every make error but the test's own exit status 1.
failure_lines() {
  [ -f "$1" ] || return 0
  awk -v own="test-$2] Error 1" '
    /^make(\[[0-9]+\])?: \*\*\* \[/ && substr($0, length($0) - length(own) + 1) == own &&
      substr($0, length($0) - length(own), 1) ~ /[[ ]/ { next }
    /^FAIL |^error: |%Error|%Fatal|Assertion|^make(\[[0-9]+\])?: \*\*\* / ||
      /Segmentation fault|Aborted|core dumped|terminate called/ { sub(/[[:space:]]+$/, ""); print }
  ' "$1" | LC_ALL=C sort
}

# CPU seconds (user and system) of the finished children of this shell, into
# the variable named first. The builtin times must run in this shell, not in a
# subshell of a pipe, so it writes to a file.
child_cpu() {
  local file
  file=$(mktemp)
  times > "$file"
  printf -v "$1" '%s' "$(awk 'NR == 2 {
    total = 0
    for (i = 1; i <= 2; i++) {
      split($i, part, "m")
      total += part[1] * 60 + substr(part[2], 1, length(part[2]) - 1)
    }
    printf "%.0f", total
  }' "$file")"
  rm -f "$file"
}

# The commit the results belong to, for the mutant runner's baseline
{
  git -C "$root" rev-parse HEAD 2> /dev/null || echo unknown
  [ -z "$(git -C "$root" status --porcelain -- rtl dv Makefile 2> /dev/null)" ] || echo modified
} > "$results/COMMIT"

# Binaries first, in one make run, so that tests sharing a binary never
# build it twice at the same time.
targets=()
build_failed=0
for name in "$@"; do
  targets+=("test-$name")
  rm -f "$results/$name" "$logs/$name.log"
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
  build_start=$(date +%s)
  child_cpu build_cpu
  # A coverage run keeps any binary left from before, so a failed build
  # fails the run here and not only through the tests
  if ! make -C "$root" --no-print-directory -j "$jobs" -k "${prerequisites[@]}" \
    > "$logs/build.log" 2>&1; then
    build_failed=1
    echo "FAIL  some test binaries did not build, log $logs/build.log"
    tail -n 20 "$logs/build.log" | sed 's/^/      /'
  fi
  child_cpu built_cpu
  echo "binaries built in $(($(date +%s) - build_start)) s, $((built_cpu - build_cpu)) CPU s"
fi

# Instrumented runs
# Every test binary writes its coverage data to its working folder (the voq
# scenarios to their own build folder), so each test runs in a folder of its
# own that links to the sources. The binaries are never remade there, so an
# edit made meanwhile cannot start parallel builds into one folder.
keep=()
for binary in "${prerequisites[@]+"${prerequisites[@]}"}"; do
  keep+=(-o "$binary")
done

run_one() {
  local name=$1
  local start
  local status=0
  start=$(date +%s)
  if [ "$coverage" = 1 ]; then
    local folder="$build/run/$name"
    rm -rf "$folder" "$build/dat/$name" "$build/$name"/coverage*.dat
    mkdir -p "$folder" "$build/dat/$name"
    for entry in Makefile dv rtl sw syn; do
      ln -s "$root/$entry" "$folder/$entry"
    done
    env -u ALN_COVERAGE_FILE make -C "$folder" --no-print-directory ROOT="$root" "${keep[@]}" \
      "test-$name" > "$logs/$name.log" 2>&1 || status=1
    for data in "$folder"/coverage*.dat "$build/$name"/coverage*.dat; do
      [ -f "$data" ] && mv "$data" "$build/dat/$name/$(basename "$data")"
    done
    rm -rf "$folder"
  else
    make -C "$root" --no-print-directory "test-$name" > "$logs/$name.log" 2>&1 || status=1
  fi
  local verdict=FAIL
  [ "$status" -eq 0 ] && verdict=PASS
  local cpu
  child_cpu cpu
  echo "$verdict $(($(date +%s) - start)) $cpu" > "$results/$name"
}
export -f run_one child_cpu
export root build coverage logs results
export keep_list="${keep[*]+"${keep[*]}"}"
printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'read -r -a keep <<< "$keep_list"; run_one "$1"' _ {}

lines() {
  [ -z "$1" ] || printf '%s\n' "$1"
}

passed=0
failed=$build_failed
known_failed=0
test_cpu=0
unexpected_pass=()
for name in "$@"; do
  read -r status secs cpu 2> /dev/null < "$results/$name" || {
    status=MISSING
    secs=0
  }
  test_cpu=$((test_cpu + ${cpu:-0}))
  log="$logs/$name.log"
  expected=$(awk -v name="$name" '
    index($0, name "\t") == 1 { print substr($0, length(name) + 2) }' "$expected_list" | LC_ALL=C sort)
  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
    [ -n "$expected" ] && unexpected_pass+=("$name")
    echo "PASS  $name (${secs}s, ${cpu:-0} CPU s)"
    continue
  fi
  found=$(failure_lines "$log" "$name")
  if [ "$status" = FAIL ] && [ -n "$expected" ] && [ "$found" = "$expected" ]; then
    known_failed=$((known_failed + 1))
    echo "KNOWN $name (${secs}s) fails as listed in dv/tests/known_issues.txt, log $log"
    printf '%s\n' "$expected" | sed 's/^/      /'
    continue
  fi
  failed=$((failed + 1))
  echo "FAIL  $name (${secs}s), log $log"
  [ "$status" = FAIL ] || echo "      no result"
  if [ "$status" = FAIL ] && [ -n "$expected" ]; then
    echo "      listed in dv/tests/known_issues.txt, but the log fails otherwise:"
    LC_ALL=C comm -13 <(lines "$expected") <(lines "$found") | sed 's/^/      not listed: /'
    LC_ALL=C comm -23 <(lines "$expected") <(lines "$found") | sed 's/^/      missing: /'
  fi
  if [ -f "$log" ]; then
    tail -n 20 "$log" | sed 's/^/      /'
  else
    echo "      no log"
  fi
done
for name in "${unexpected_pass[@]+"${unexpected_pass[@]}"}"; do
  echo "note: $name passes but is listed as a known issue"
done
echo "known issues failing: $known_failed"
echo "test runs: $test_cpu CPU s"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ $((passed + known_failed)) -gt 0 ]
