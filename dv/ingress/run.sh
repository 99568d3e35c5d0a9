#!/usr/bin/env bash
# ============================================================================
# run.sh : Builds and runs the channel framing bench with Verilator
# ============================================================================
set -u
cd "$(dirname "$0")/../.."

build="${INGRESS_BUILD:-build/ingress}"
rtl="${RTL_DIR:-rtl}"
seed="${SEED:-1}"
passed=0
failed=0
mkdir -p "$build"

record() {
  if [ "$2" -eq 0 ]; then
    echo "PASS $1"
    passed=$((passed + 1))
  else
    echo "FAIL $1"
    failed=$((failed + 1))
  fi
}

finish() {
  echo "ingress: ${passed} passed, ${failed} failed"
  [ "$failed" -eq 0 ]
  exit $?
}

# ============================================================================
# Build
# ============================================================================

verilator --binary --timing --assert -O2 -Wno-fatal -Wno-lint -Wno-style \
  --top-module tb_ingress_chan -Mdir "$build/obj" -o tb_ingress_chan \
  -CFLAGS -O2 \
  "$rtl/sit_pkg.sv" "$rtl/sit_ingress_chan.sv" dv/ingress/tb_ingress_chan.sv \
  >"$build/build.log" 2>&1
status=$?
record "bench build" $status
if [ "$status" -ne 0 ]; then
  tail -n 30 "$build/build.log"
  finish
fi

# ============================================================================
# Runs
# ============================================================================

run_mode() {
  local name="$1"
  local run_seed="$2"
  shift 2
  local log="$build/$name.log"
  "$build/obj/tb_ingress_chan" +verilator+seed+"$run_seed" "$@" >"$log" 2>&1
  local status=$?
  grep -E "^framing:" "$log" | sed "s/^framing:/${name}:/"
  if [ "$status" -ne 0 ] || ! grep -q "TEST PASSED" "$log"; then
    grep -E "differs|expected|shape|Assertion|%Error" "$log" | head -n 10
    record "$name" 1
  else
    record "$name" 0
  fi
}

run_mode clean "$seed" +uploads=300 +error_pct=0 +busy_pct=0
run_mode errors $((seed + 1)) +uploads=500 +error_pct=40
run_mode bank_busy $((seed + 2)) +uploads=300 +error_pct=20 +busy_pct=40
run_mode backpressure $((seed + 3)) +uploads=300 +error_pct=20 +ready_pct=10 +gap_pct=0

finish
