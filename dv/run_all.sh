#!/usr/bin/env bash
# ============================================================================
# run_all.sh : Runs every unit bench and the top-level tests
# ============================================================================
set -u
cd "$(dirname "$0")/.."
ci=0
if [ "${1:-}" = "--ci" ]; then
  ci=1
  shift
fi
sim="${1:?usage: run_all.sh [--ci] SIMULATOR}"

total_pass=0
total_fail=0
mkdir -p build/logs

# ============================================================================
# Suites, all started at once
# ============================================================================

# The two unit benches run on one processor each for most of their time,
# so they run beside the top-level tests rather than ahead of them. Each
# suite writes its own log, and the logs are shown in order at the end.
#
# With --ci every top-level test runs once, see below. Under CI_SLOTS
# (dv/ci_slots.sh) a unit bench holds one processor slot for its whole run.
pids=()

source dv/ci_slots.sh

# NAME SLOTS SCRIPT ARGS...; SLOTS is 1 for a suite that runs one job at a
# time and 0 for one that takes its own slots
start_suite() {
  local name="$1" slots="$2"
  shift 2
  local log="build/logs/${name}.log"
  rm -f "$log" "build/logs/${name}.status" "build/logs/${name}.seconds"
  if [ ! -f "$1" ]; then
    echo "${name}: script $1 is missing" >"$log"
    echo 127 >"build/logs/${name}.status"
    return
  fi
  [ "$slots" -eq 1 ] && take_slots
  (
    start=$SECONDS
    if [ "$slots" -eq 1 ]; then
      unset CI_SLOTS
      bash "$@" >"$log" 2>&1
    else
      bash "$@" >"$log" 2>&1
    fi
    echo $? >"build/logs/${name}.status"
    echo $((SECONDS - start)) >"build/logs/${name}.seconds"
  ) &
  pids+=($!)
  drop_slots
}

suites=(tse qrd rot ingress kbest top)
if [ "$ci" -eq 1 ]; then
  # The instrumented build of the full configuration holds sixteen engines
  # of sixteen levels and takes longer to compile than every test it would
  # run, so the full-configuration tests and the coverage skip list run on
  # SIMULATOR, and the coverage comes from the reduced configuration.
  mapfile -t skipped < <(grep -vE '^[[:space:]]*(#|$)' dv/coverage/skipped.list | awk '{print $1}')
  reduced=()
  on_sim=("${skipped[@]}")
  while read -r name cfg _; do
    case "$name" in '' | \#*) continue ;; esac
    keep=1
    for s in "${skipped[@]}"; do [ "$s" = "$name" ] && keep=0; done
    [ "$keep" -eq 1 ] || continue
    if [ "$cfg" = "small" ]; then
      reduced+=("$name")
    else
      on_sim+=("$name")
    fi
  done < <(cat dv/tests/tests.list dv/coverage/known_failures.list)
  suites=(tse qrd rot ingress kbest top coverage)
  start_suite coverage 0 dv/coverage/run.sh "${reduced[@]}"
  start_suite top 0 dv/run_tests.sh "$sim" "${on_sim[@]}"
else
  start_suite top 0 dv/run_tests.sh "$sim"
fi
start_suite tse 1 dv/tse/run.sh
start_suite qrd 1 dv/qrd/run.sh
start_suite rot 1 dv/rot/run.sh
start_suite ingress 1 dv/ingress/run.sh
BUILD_JOBS=1 start_suite kbest 1 dv/kbest/run.sh
for pid in "${pids[@]}"; do
  wait "$pid"
done

# ============================================================================
# Results
# ============================================================================

for name in "${suites[@]}"; do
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
