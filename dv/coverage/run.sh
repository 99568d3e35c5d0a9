#!/usr/bin/env bash
# ============================================================================
# run.sh : Line, branch and cover point coverage of the top-level tests
# ============================================================================
#
# Usage: dv/coverage/run.sh [TEST...]
#   Runs the tests (all, or the named ones) through dv/run_tests.sh in its
#   coverage mode, merges the databases of the passing tests and prints the
#   figures. JOBS, BUILD_JOBS and REUSE_BUILD are passed on to the runner.
#   COVERAGE_CONFIG=small (or full) keeps only the listed tests of that
#   configuration when no test is named, as continuous integration does
#   for the reduced one. COVERAGE_BUILD sets the folder (build/coverage).
#   The tests of dv/coverage/full.list are added on the simulator of make
#   test, for their cover bins, unless COVERAGE_FULL=0.
set -u
cd "$(dirname "$0")/../.."

only=("$@")
build="${COVERAGE_BUILD:-build/coverage}"
config="${COVERAGE_CONFIG:-}"
exclusions="dv/coverage/exclusions.txt"
mkdir -p "$build"

passed=0
failed=0

check() {
  if [ "$2" -eq 0 ]; then
    passed=$((passed + 1))
  else
    echo "FAIL $1"
    failed=$((failed + 1))
  fi
}

finish() {
  echo "coverage run time ${SECONDS} s"
  echo "coverage: ${passed} passed, ${failed} failed"
  [ "$failed" -eq 0 ]
  exit $?
}

# ============================================================================
# Builds and test runs, one database per test
# ============================================================================

# The report reads the sources that were built, not the tree of later edits
if [ "${REUSE_BUILD:-0}" != "1" ] || [ ! -d "$build/src/rtl" ]; then
  rm -rf "$build/src"
  mkdir -p "$build/src"
  cp -r rtl "$build/src/rtl"
fi

# Without names, every listed test runs except those of the skip list
skip_list="dv/coverage/skipped.list"
if [ "${#only[@]}" -eq 0 ]; then
  mapfile -t skipped < <(grep -vE '^[[:space:]]*(#|$)' "$skip_list" | awk '{print $1}')
  while read -r name cfg _; do
    case "$name" in '' | \#*) continue ;; esac
    keep=1
    [ -z "$config" ] || [ "$cfg" = "$config" ] || keep=0
    for s in "${skipped[@]}"; do [ "$s" = "$name" ] && keep=0; done
    [ "$keep" -eq 1 ] && only+=("$name")
  done < <(cat dv/tests/tests.list dv/coverage/known_failures.list)
  for s in "${skipped[@]}"; do echo "coverage: $s skipped, reason in $skip_list"; done
fi

TB_BUILD="$build" bash dv/run_tests.sh --coverage verilator "${only[@]}" | tee "$build/tests.log"
status=${PIPESTATUS[0]}
line=$(grep -E '^[0-9]+ passed, [0-9]+ failed(, [0-9]+ known failures)?$' "$build/tests.log" | tail -n 1)
if [ -z "$line" ]; then
  check "test runner, no result line" 1
  finish
fi
passed=$((passed + $(echo "$line" | grep -oE '^[0-9]+')))
test_fail=$(echo "$line" | grep -oE '[0-9]+ failed' | grep -oE '[0-9]+')
[ "$status" -ne 0 ] && [ "$test_fail" -eq 0 ] && test_fail=1
failed=$((failed + test_fail))

# Every configuration that was built, and the model library, count as one
# check each
for dir in "$build"/*/; do
  [ -f "$dir/built" ] || continue
  cfg=$(basename "$dir")
  what="the $cfg configuration"
  [ "$cfg" = "model" ] && what="the reference model"
  status=0
  [ "$(cat "$dir/built")" = "ok" ] || status=1
  [ "$status" -eq 0 ] || tail -n 20 "$dir/build.log"
  check "build of $what, see $dir/build.log" "$status"
done

databases=()
while read -r name; do
  databases+=("$build/dat/${name}.dat")
done <"$build/passed.list"

# ============================================================================
# Cover bins of the full configuration
# ============================================================================

# The instrumented full configuration takes far longer to build than its
# tests run, and even without the design's coverage its build generates
# about three times the C++ of the reduced one. The tests of the full list
# therefore run on the simulator of make test, and the report takes the
# lane bins that the bench prints into their logs. They add no line or
# branch point.
full_build="$build/full_bench"
full_names=()
bench_logs=()
if [ "${COVERAGE_FULL:-1}" != "0" ]; then
  while read -r name _; do
    case "$name" in '' | \#*) continue ;; esac
    keep=1
    for o in "${only[@]}"; do [ "$o" = "$name" ] && keep=0; done
    [ "$keep" -eq 1 ] && full_names+=("$name")
  done <dv/coverage/full.list
fi
if [ "${#full_names[@]}" -gt 0 ]; then
  full_start=$SECONDS
  mkdir -p "$full_build"
  probe="$full_build/print_var.mk"
  printf 'print-var:\n\t@echo $(SIM)\n' >"$probe"
  sim="${SIM:-$(make -s --no-print-directory -f Makefile -f "$probe" print-var 2>/dev/null)}"
  TB_BUILD="$full_build" MODEL_BUILD="$build/model" \
    bash dv/run_tests.sh "$sim" "${full_names[@]}" | tee "$build/full_bench.log"
  status=${PIPESTATUS[0]}
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed(, [0-9]+ known failures)?$' "$build/full_bench.log" | tail -n 1)
  if [ -z "$line" ]; then
    check "full-configuration run on the simulator, no result line" 1
  else
    passed=$((passed + $(echo "$line" | grep -oE '^[0-9]+')))
    test_fail=$(echo "$line" | grep -oE '[0-9]+ failed' | grep -oE '[0-9]+')
    [ "$status" -ne 0 ] && [ "$test_fail" -eq 0 ] && test_fail=1
    failed=$((failed + test_fail))
  fi
  if [ -f "$full_build/passed.list" ]; then
    while read -r name; do
      bench_logs+=("$full_build/${name}.log")
    done <"$full_build/passed.list"
  fi
  echo "full-configuration run on the simulator: $((SECONDS - full_start)) s"
fi

# ============================================================================
# Merge and report
# ============================================================================

# Only passing tests count towards the figures
merged="$build/merged.dat"
rm -f "$merged"
if [ "${#databases[@]}" -eq 0 ]; then
  check "merge, no database of a passing test" 1
  finish
fi
verilator_coverage --write "$merged" "${databases[@]}" >"$build/merge.log" 2>&1
status=$?
[ -s "$merged" ] || status=1
[ "$status" -eq 0 ] || cat "$build/merge.log"
check "merge of ${#databases[@]} databases" "$status"
[ "$status" -eq 0 ] || finish

# Annotated sources for reading the gaps
verilator_coverage --annotate "$build/annotated" --annotate-all "$merged" >"$build/annotate.log" 2>&1

# The report sums the per-test databases itself, see report.py
python3 dv/coverage/report.py --data "${databases[@]}" --exclusions "$exclusions" \
  --target 90 --summary "$build/summary.txt" --misses "$build/misses.txt" --root "$build/src" \
  --new-rtl dv/coverage/new_rtl.txt --bench-log "${bench_logs[@]}"
status=$?
report_line=$(grep -E '^report: [0-9]+ passed, [0-9]+ failed' "$build/summary.txt" 2>/dev/null)
if [ -z "$report_line" ]; then
  check "coverage report, no result line" 1
else
  report_pass=$(echo "$report_line" | grep -oE '[0-9]+ passed' | grep -oE '[0-9]+')
  report_fail=$(echo "$report_line" | grep -oE '[0-9]+ failed' | grep -oE '[0-9]+')
  [ "$status" -ne 0 ] && [ "$report_fail" -eq 0 ] && report_fail=1
  passed=$((passed + report_pass))
  failed=$((failed + report_fail))
fi

finish
