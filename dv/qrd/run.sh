#!/usr/bin/env bash
# ============================================================================
# run.sh : Builds and runs the QR unit bench with Verilator
# ============================================================================
set -u
cd "$(dirname "$0")/../.."

build="${QRD_BUILD:-build/qrd}"
ref=dv/qrd/qrd_ref.py
source dv/bench_run.sh qrd || exit 1

# ============================================================================
# Generated seed table matches its generator
# ============================================================================

python3 "$ref" rom "$build/rom_check.sv"
diff -q "$build/rom_check.sv" "$rtl/sit_qrd_rsqrt_rom.sv" >/dev/null
record "seed table up to date" $?

# ============================================================================
# Vectors
# ============================================================================

# Four-column sets as in the previous release, then sets with eight-column
# matrices, two generators at a time
gen() {
  python3 "$ref" gen "$build/$1" --seed "$2" "${@:3}" || echo fail >>"$build/gen.status"
}
rm -f "$build/gen.status"
gen random "$seed" --count 400 &
gen stress $((seed + 1)) --count 150 --token-rate 0.15
wait
gen throughput $((seed + 2)) --count 1024 --token-rate 0 &
gen latency $((seed + 3)) --count 60 --token-rate 0.1
gen tokens $((seed + 4)) --count 200 --token-rate 0.6
wait
gen mixed $((seed + 5)) --count 400 --wide-rate 0.5 &
gen mixed_stress $((seed + 6)) --count 150 --token-rate 0.15 --wide-rate 0.5
wait
gen wide_throughput $((seed + 7)) --count 1024 --token-rate 0 --wide-rate 1 &
gen mixed_latency $((seed + 8)) --count 60 --token-rate 0.1 --wide-rate 0.5
wait
gen_ok=0
[ -f "$build/gen.status" ] && gen_ok=1
record "vector generation" $gen_ok
[ "$gen_ok" -eq 0 ] || finish

# ============================================================================
# Build
# ============================================================================

build_bench tb_qrd "$rtl/sit_pkg.sv" "$rtl/common/sit_fifo.sv" "$rtl/sit_qrd_rsqrt_rom.sv" \
  "$rtl/sit_qrd_row.sv" "$rtl/sit_qrd_sort.sv" "$rtl/sit_qrd.sv" dv/qrd/tb_qrd.sv

# ============================================================================
# Runs
# ============================================================================

run_mode() {
  local name="$1"
  local dir="$2"
  shift 2
  run_case "$name" "random|stress|tokens|throughput|latency" \
    "differs|expected|watchdog|Assertion|%Error" \
    "$build/obj/tb_qrd" +verilator+seed+"$seed" +req="$build/$dir/req.hex" \
    +rsp="$build/$dir/rsp.hex" "$@"
}

run_mode random random +mode=random +valid_pct=70 +ready_pct=70 \
  +got="$build/random/got.hex"
run_mode stress stress +mode=stress +valid_pct=30 +ready_pct=10
run_mode tokens tokens +mode=tokens +valid_pct=95 +ready_pct=3
run_mode throughput throughput +mode=throughput +valid_pct=100 +ready_pct=100 \
  +limit=25600
run_mode latency latency +mode=latency +valid_pct=100 +ready_pct=100
run_mode mixed mixed +mode=random +valid_pct=70 +ready_pct=70 +got="$build/mixed/got.hex"
run_mode mixed_stress mixed_stress +mode=stress +valid_pct=30 +ready_pct=10
run_mode wide_throughput wide_throughput +mode=throughput +valid_pct=100 +ready_pct=100 \
  +limit=51200
run_mode mixed_latency mixed_latency +mode=latency +valid_pct=100 +ready_pct=100

# Error of the design's results against a floating-point sorted QR
wide_limit=4
for dir in random mixed; do
  if [ -f "$build/$dir/got.hex" ]; then
    python3 "$ref" check "$build/$dir" --limit-q-wide "$wide_limit" --limit-r-wide "$wide_limit"
    record "float accuracy $dir" $?
  else
    record "float accuracy $dir" 1
  fi
done

finish
