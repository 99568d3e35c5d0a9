#!/usr/bin/env bash
# ============================================================================
# run_all.sh : Runs every unit bench and the top-level tests
# ============================================================================
set -u
cd "$(dirname "$0")/.."
sim="${1:?usage: run_all.sh SIMULATOR}"

total_pass=0
total_fail=0

run_suite() {
  local name="$1"
  shift
  local log="build/logs/${name}.log"
  mkdir -p build/logs
  echo "=== ${name}"
  if [ ! -f "$1" ]; then
    echo "${name}: script $1 is missing, counted as one failure"
    total_fail=$((total_fail + 1))
    return
  fi
  bash "$@" 2>&1 | tee "$log"
  local status=${PIPESTATUS[0]}
  local line
  line=$(grep -E '^[A-Za-z]*:? ?[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  if [ -z "$line" ]; then
    echo "${name}: no result line, counted as one failure"
    total_fail=$((total_fail + 1))
    return
  fi
  local pass fail
  pass=$(echo "$line" | grep -oE '[0-9]+ passed' | grep -oE '[0-9]+')
  fail=$(echo "$line" | grep -oE '[0-9]+ failed' | grep -oE '[0-9]+')
  if [ "$status" -ne 0 ] && [ "$fail" -eq 0 ]; then
    fail=1
  fi
  total_pass=$((total_pass + pass))
  total_fail=$((total_fail + fail))
}

run_suite tse dv/tse/run.sh
run_suite qrd dv/qrd/run.sh
run_suite top dv/run_tests.sh "$sim"

echo "${total_pass} passed, ${total_fail} failed"
[ "$total_fail" -eq 0 ]
