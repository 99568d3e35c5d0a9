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

# Sets: seed offset, generator options and run options. Four-column sets as
# in the previous release, then sets with eight-column matrices.
declare -A set_seed set_options run_options
while read -r name offset options; do
  set_seed[$name]=$offset
  set_options[$name]="${options%%|*}"
  run_options[$name]="${options#*|}"
done <<'EOF'
random          0 --count 400                                   | +mode=random +valid_pct=70 +ready_pct=70
stress          1 --count 150 --token-rate 0.15                 | +mode=stress +valid_pct=30 +ready_pct=10
throughput      2 --count 1024 --token-rate 0                   | +mode=throughput +valid_pct=100 +ready_pct=100 +limit=25600
latency         3 --count 60 --token-rate 0.1                   | +mode=latency +valid_pct=100 +ready_pct=100
tokens          4 --count 200 --token-rate 0.6                  | +mode=tokens +valid_pct=95 +ready_pct=3
mixed           5 --count 400 --wide-rate 0.5                   | +mode=random +valid_pct=70 +ready_pct=70
mixed_stress    6 --count 150 --token-rate 0.15 --wide-rate 0.5 | +mode=stress +valid_pct=30 +ready_pct=10
wide_throughput 7 --count 1024 --token-rate 0 --wide-rate 1     | +mode=throughput +valid_pct=100 +ready_pct=100 +limit=51200
mixed_latency   8 --count 60 --token-rate 0.1 --wide-rate 0.5   | +mode=latency +valid_pct=100 +ready_pct=100
EOF

# SET
gen() {
  local options
  read -ra options <<<"${set_options[$1]}"
  python3 "$ref" gen "$build/$1" --seed $((seed + set_seed[$1])) "${options[@]}" ||
    echo "$1" >>"$build/gen.status"
}

# Two sets at a time. A faulted copy makes each set just before its run
# instead, so that a stopped bench makes none that it does not run.
rm -f "$build/gen.status"
if [ "$stop_on_fail" != 1 ]; then
  gen random &
  gen stress
  wait
  gen throughput &
  gen latency
  gen tokens
  wait
  gen mixed &
  gen mixed_stress
  wait
  gen wide_throughput &
  gen mixed_latency
  wait
  gen_ok=0
  [ -f "$build/gen.status" ] && gen_ok=1
  record "vector generation" $gen_ok
  [ "$gen_ok" -eq 0 ] || finish
fi

# ============================================================================
# Build
# ============================================================================

build_bench tb_qrd "$rtl/sit_pkg.sv" "$rtl/common/sit_fifo.sv" "$rtl/sit_qrd_rsqrt_rom.sv" \
  "$rtl/sit_qrd_row.sv" "$rtl/sit_qrd_sort.sv" "$rtl/sit_qrd.sv" dv/qrd/tb_qrd.sv

# ============================================================================
# Runs
# ============================================================================

runs=(random stress tokens throughput latency mixed mixed_stress wide_throughput mixed_latency)

# NAME, on the set of the same name. The random runs also write their
# results for the float check.
run_mode() {
  local name="$1" options
  read -ra options <<<"${run_options[$name]}"
  case "$name" in random | mixed) options+=(+got="$build/$name/got.hex") ;; esac
  if [ "$stop_on_fail" = 1 ]; then
    stopped "$name" && return
    gen "$name"
    if [ -f "$build/gen.status" ]; then
      record "vector generation $name" 1
      return
    fi
  fi
  run_case "$name" "random|stress|tokens|throughput|latency" \
    "differs|expected|watchdog|Assertion|%Error" \
    "$build/obj/tb_qrd" +verilator+seed+"$seed" +req="$build/$name/req.hex" \
    +rsp="$build/$name/rsp.hex" "${options[@]}"
}

# A faulted copy starts with the shortest runs that mix four- and
# eight-column matrices with end tokens, and then takes the others in their
# usual order
if [ "$stop_on_fail" = 1 ]; then
  first=(mixed_latency mixed)
  ordered=()
  for name in "${first[@]}" "${runs[@]}"; do
    [[ " ${runs[*]} " == *" $name "* && " ${ordered[*]} " != *" $name "* ]] && ordered+=("$name")
  done
  runs=("${ordered[@]}")
fi

for name in "${runs[@]}"; do
  run_mode "$name"
done

# Error of the design's results against a floating-point sorted QR
wide_limit=4
for dir in random mixed; do
  stopped "float accuracy $dir" && continue
  if [ -f "$build/$dir/got.hex" ]; then
    python3 "$ref" check "$build/$dir" --limit-q-wide "$wide_limit" --limit-r-wide "$wide_limit"
    record "float accuracy $dir" $?
  else
    record "float accuracy $dir" 1
  fi
done

finish
