#!/usr/bin/env bash
# ============================================================================
# run.sh : Builds and runs the tree search engine testbench
# ============================================================================
set -u
root="$(cd "$(dirname "$0")/../.." && pwd)"
build="${TSE_BUILD:-${root}/build/tse}"
rtl="${RTL_DIR:-${root}/rtl}"
mkdir -p "${build}"

# Build, four contexts and a reduced build with two
build_bench() {
  local name="$1"
  shift
  if ! verilator --binary --timing --assert -j 0 -O2 \
    -Wno-fatal -Wno-lint -Wno-style "$@" \
    --top-module tb_tse --Mdir "${build}/${name}" -o tb_tse \
    -CFLAGS "-O2 -std=c++17" \
    "${rtl}/sit_pkg.sv" "${rtl}/sit_tse_expand.sv" "${rtl}/sit_tse.sv" \
    "${root}/dv/tse/tb_tse.sv" "${root}/dv/tse/tse_ref.cc" >"${build}/${name}.log" 2>&1; then
    tail -n 30 "${build}/${name}.log"
    echo "tse: build ${name} failed"
    echo "0 passed, 1 failed"
    exit 1
  fi
}

build_bench obj
build_bench obj2 +define+TSE_CONTEXTS=2

# Runs: bench, mode (-1 mixes every mode), seed, loads, ready percent, load
# rate, cycle of a reset with searches in flight (-1 for none), percent of
# soft loads
runs=(
  "obj 0 11 600 100 40 -1 0"
  "obj 0 12 600 60 30 -1 0"
  "obj 1 21 400 80 30 -1 0"
  "obj 2 31 300 70 30 -1 0"
  "obj 3 41 600 90 40 -1 0"
  "obj 4 51 300 50 30 -1 0"
  "obj -1 61 800 70 50 -1 0"
  "obj -1 62 800 100 100 -1 0"
  "obj -1 71 500 70 60 2000 0"
  "obj2 -1 81 400 70 50 -1 0"
  "obj 5 91 400 70 40 -1 0"
  "obj 6 92 400 70 40 -1 0"
  "obj 7 93 300 70 40 -1 0"
  "obj 0 111 600 100 40 -1 100"
  "obj 0 112 600 60 30 -1 100"
  "obj 1 121 400 80 30 -1 100"
  "obj 2 131 300 70 30 -1 100"
  "obj 3 141 600 90 40 -1 100"
  "obj 4 151 300 50 30 -1 100"
  "obj 5 191 400 70 40 -1 100"
  "obj 6 192 400 70 40 -1 100"
  "obj 7 193 300 70 40 -1 100"
  "obj -1 161 800 70 50 -1 50"
  "obj -1 162 800 100 100 -1 50"
  "obj -1 163 400 70 10 -1 50"
  "obj -1 171 500 70 60 2000 50"
  "obj2 -1 181 400 70 50 -1 50"
)

total_pass=0
total_fail=0
for run in "${runs[@]}"; do
  read -r bench mode seed loads ready rate reset soft <<<"${run}"
  log="${build}/run_${bench}_m${mode}_s${seed}.log"
  "${build}/${bench}/tb_tse" +mode="${mode}" +seed="${seed}" +loads="${loads}" \
    +ready="${ready}" +rate="${rate}" +reset_at="${reset}" +soft="${soft}" >"${log}" 2>&1
  status=$?
  line=$(grep -E '^tse: [0-9]+ passed, [0-9]+ failed' "${log}" | tail -n 1)
  if [ -z "${line}" ]; then
    echo "mode ${mode} seed ${seed}: no result line (exit ${status}), counted as one failure"
    tail -n 20 "${log}"
    total_fail=$((total_fail + 1))
    continue
  fi
  pass=$(echo "${line}" | grep -oE '[0-9]+ passed' | grep -oE '[0-9]+')
  fail=$(echo "${line}" | grep -oE '[0-9]+ failed' | grep -oE '[0-9]+')
  if [ "${status}" -ne 0 ] && [ "${fail}" -eq 0 ]; then
    fail=1
  fi
  grep -E '^tse: seed|^tse_ref: [0-9]+ threshold' "${log}"
  if [ "${fail}" -ne 0 ]; then
    grep -E 'tse:|tse_ref|Assertion|%Error|  (got|expected|load|entry)' "${log}" | head -n 30
  fi
  total_pass=$((total_pass + pass))
  total_fail=$((total_fail + fail))
done

echo "${total_pass} passed, ${total_fail} failed"
[ "${total_fail}" -eq 0 ]
