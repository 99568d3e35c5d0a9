#!/usr/bin/env bash
# ============================================================================
# run.sh : Builds and runs the rotation unit bench with Verilator
# ============================================================================
set -u
cd "$(dirname "$0")/../.."

build="${ROT_BUILD:-build/rot}"
ref=dv/rot/rot_ref.py
source dv/bench_run.sh rot || exit 1

# ============================================================================
# Vectors
# ============================================================================

gen_ok=0
python3 "$ref" "$build/random" --seed "$seed" --count 1500 --kind random || gen_ok=1
python3 "$ref" "$build/narrow" --seed $((seed + 1)) --count 600 --kind narrow || gen_ok=1
python3 "$ref" "$build/extreme" --seed $((seed + 2)) --count 600 --kind extreme || gen_ok=1
python3 "$ref" "$build/ties" --seed $((seed + 3)) --count 400 --kind ties || gen_ok=1
python3 "$ref" "$build/throughput" --seed $((seed + 4)) --count 1024 --kind full \
  --bad-rate 0 --invalid-rate 0 || gen_ok=1
python3 "$ref" "$build/bad" --seed $((seed + 5)) --count 400 --kind random \
  --bad-rate 0.4 --invalid-rate 0.4 || gen_ok=1
record "vector generation" $gen_ok
[ "$gen_ok" -eq 0 ] || finish

# ============================================================================
# Build
# ============================================================================

build_bench tb_rot "$rtl/sit_pkg.sv" "$rtl/common/sit_fifo.sv" "$rtl/sit_rot.sv" dv/rot/tb_rot.sv

# ============================================================================
# Runs
# ============================================================================

run_mode() {
  local name="$1"
  local dir="$2"
  shift 2
  run_case "$name" "$name" "differs|ytilde|timing|watchdog|Assertion|%Error" \
    "$build/obj/tb_rot" +verilator+seed+"$seed" +dir="$build/$dir" +mode="$name" "$@"
}

run_mode random random +valid_pct=70 +ready_pct=70
run_mode narrow narrow +valid_pct=90 +ready_pct=90
run_mode extreme extreme +valid_pct=80 +ready_pct=50
run_mode ties ties +valid_pct=60 +ready_pct=80
run_mode backpressure random +valid_pct=100 +ready_pct=10
run_mode bad bad +valid_pct=85 +ready_pct=85
run_mode throughput throughput +valid_pct=100 +ready_pct=100

finish
