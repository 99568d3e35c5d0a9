#!/usr/bin/env bash
# ============================================================================
# run_all.sh : Runs every unit bench and the top-level tests
# ============================================================================
set -u
cd "$(dirname "$0")/.."
sim="${1:?usage: run_all.sh SIMULATOR}"

total_pass=0
total_fail=0
mkdir -p build/logs

# ============================================================================
# Suites, all started at once
# ============================================================================

# The two unit benches run on one or two processors each for most of their
# time, so they run beside the top-level tests rather than ahead of them.
# Each suite writes its own log, and the logs are shown in order at the end.
pids=()

start_suite() {
  local name="$1"
  shift
  local log="build/logs/${name}.log"
  rm -f "$log" "build/logs/${name}.status" "build/logs/${name}.seconds"
  if [ ! -f "$1" ]; then
    echo "${name}: script $1 is missing" >"$log"
    echo 127 >"build/logs/${name}.status"
    return
  fi
  (
    start=$SECONDS
    bash "$@" >"$log" 2>&1
    echo $? >"build/logs/${name}.status"
    echo $((SECONDS - start)) >"build/logs/${name}.seconds"
  ) &
  pids+=($!)
}

start_suite top dv/run_tests.sh "$sim"
start_suite tse dv/tse/run.sh
start_suite qrd dv/qrd/run.sh
for pid in "${pids[@]}"; do
  wait "$pid"
done

# ============================================================================
# Results
# ============================================================================

for name in tse qrd top; do
  log="build/logs/${name}.log"
  echo "=== ${name} ($(cat "build/logs/${name}.seconds" 2>/dev/null || echo '?') s)"
  cat "$log"
  status=$(cat "build/logs/${name}.status" 2>/dev/null || echo 1)
  line=$(grep -E '^[A-Za-z]*:? ?[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  if [ -z "$line" ]; then
    echo "${name}: no result line (exit ${status}), counted as one failure"
    total_fail=$((total_fail + 1))
    continue
  fi
  pass=$(echo "$line" | grep -oE '[0-9]+ passed' | grep -oE '[0-9]+')
  fail=$(echo "$line" | grep -oE '[0-9]+ failed' | grep -oE '[0-9]+')
  if [ "$status" -ne 0 ] && [ "$fail" -eq 0 ]; then
    fail=1
  fi
  total_pass=$((total_pass + pass))
  total_fail=$((total_fail + fail))
done

echo "${total_pass} passed, ${total_fail} failed"
[ "$total_fail" -eq 0 ]
