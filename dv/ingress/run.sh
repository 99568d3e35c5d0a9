#!/usr/bin/env bash
# ============================================================================
# run.sh : Builds and runs the channel framing bench with Verilator
# ============================================================================
set -u
cd "$(dirname "$0")/../.."

build="${INGRESS_BUILD:-build/ingress}"
source dv/bench_run.sh ingress || exit 1

# ============================================================================
# Build
# ============================================================================

build_bench tb_ingress_chan "$rtl/sit_pkg.sv" "$rtl/sit_ingress_chan.sv" \
  dv/ingress/tb_ingress_chan.sv

# ============================================================================
# Runs
# ============================================================================

run_mode() {
  local name="$1"
  local run_seed="$2"
  shift 2
  run_case "$name" framing "differs|expected|shape|Assertion|%Error" \
    "$build/obj/tb_ingress_chan" +verilator+seed+"$run_seed" "$@"
}

run_mode clean "$seed" +uploads=300 +error_pct=0 +busy_pct=0
run_mode errors $((seed + 1)) +uploads=500 +error_pct=40
run_mode bank_busy $((seed + 2)) +uploads=300 +error_pct=20 +busy_pct=40
run_mode backpressure $((seed + 3)) +uploads=300 +error_pct=20 +ready_pct=10 +gap_pct=0

finish
