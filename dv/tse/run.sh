#!/usr/bin/env bash
# ============================================================================
# run.sh : Builds and runs the tree search engine testbench
# ============================================================================
set -u
root="$(cd "$(dirname "$0")/../.." && pwd)"
build="${TSE_BUILD:-${root}/build/tse}"
rtl="${RTL_DIR:-${root}/rtl}"
mkdir -p "${build}"

# Engine modules in the order of the file list
mapfile -t engine < <(grep -E '^rtl/sit_tse[a-z_]*[.]sv$' "${rtl}/sit.f" | sed "s#^rtl/#${rtl}/#")
if [ "${#engine[@]}" -eq 0 ]; then
  echo "tse: no engine module in ${rtl}/sit.f"
  echo "0 passed, 1 failed"
  exit 1
fi
sources=(
  "${rtl}/sit_pkg.sv"
  "${engine[@]}"
  "${root}/dv/tse/tb_tse.sv"
  "${root}/dv/tse/tse_ref.cc"
)

# Build, four contexts and a reduced build with two. The model is compiled
# at -O1 and its initial code at -O0, because at -O2 throughout the build
# took 1.7 times as long for a run only 15 percent faster. A bench is rebuilt
# only when the stamp of its command and source contents changes.
build_bench() {
  local name="$1"
  shift
  local command=(verilator --binary --timing --assert -j 2 -O2
    -Wno-fatal -Wno-lint -Wno-style "$@"
    --top-module tb_tse --Mdir "${build}/${name}" -o tb_tse
    -CFLAGS "-std=c++17" -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
    "${sources[@]}")
  local stamp
  stamp="$( (echo "${command[*]}"; cat "${sources[@]}") | md5sum | cut -d' ' -f1)"
  if [ -x "${build}/${name}/tb_tse" ] && [ -f "${build}/${name}.stamp" ] &&
    [ "$(cat "${build}/${name}.stamp")" = "${stamp}" ]; then
    echo "tse: bench ${name} is up to date"
    return
  fi
  rm -f "${build}/${name}.stamp"
  if ! "${command[@]}" >"${build}/${name}.log" 2>&1; then
    tail -n 30 "${build}/${name}.log"
    echo "tse: build ${name} failed"
    echo "0 passed, 1 failed"
    exit 1
  fi
  echo "${stamp}" >"${build}/${name}.stamp"
}

# Each bench is built when its first run comes, so that a faulted copy
# stopped by an early run of one bench does not build the other
declare -A bench_options=([obj]="" [obj2]="+define+TSE_CONTEXTS=2")
declare -A bench_built
bench_ready() {
  local name="$1" options
  [ -z "${bench_built[${name}]:-}" ] || return 0
  read -r -a options <<<"${bench_options[${name}]}"
  build_bench "${name}" "${options[@]}"
  bench_built[${name}]=1
}

# Runs: bench, mode (-1 mixes modes 0 to 7), seed, loads, ready percent,
# load rate, cycle of a reset with searches in flight (-1 for none), percent
# of soft loads, stray stop pulses per thousand cycles of each context, and
# percent of soft loads whose stop is placed against the phase switch
# (deadline, budget or cap, before, at or after it), yields per thousand
# cycles in which the engine offers one, and percent of loads with five to
# eight streams (10 to 16 levels). A yield is a budget pulse in the next
# cycle, and one in four also meets a deadline pulse. Modes: 0 small, 1 mixed
# sizes, 2 tiny g, 3 exact ties, 4 extreme values, 5 near-singular,
# 6 saturated and distant centers, 7 BPSK beside 4096-QAM, 8 small trees at
# high SNR, where phase 1 often ends at its first leaf. With five to eight
# streams, modes 0, 3, 5, 6 and 8 draw BPSK and QPSK (half of them 8x8
# QPSK, a quarter of the rest with 16-QAM or 64-QAM on one or two streams),
# modes 1, 2 and 4 draw up to 64-QAM (half the loads of 2 and 4 up to QPSK),
# and mode 7 sets BPSK beside 64-QAM.
runs=(
  "obj 0 11 600 100 40 -1 0 0"
  "obj 0 12 600 60 30 -1 0 0"
  "obj 1 21 400 80 30 -1 0 0"
  "obj 2 31 300 70 30 -1 0 0"
  "obj 3 41 600 90 40 -1 0 0"
  "obj 4 51 300 50 30 -1 0 0"
  "obj -1 61 800 70 50 -1 0 0"
  "obj -1 62 800 100 100 -1 0 0"
  "obj -1 71 500 70 60 2000 0 0"
  "obj2 -1 81 400 70 50 -1 0 0"
  "obj 5 91 200 70 40 -1 0 20"
  "obj 6 92 400 70 40 -1 0 20"
  "obj 7 93 150 70 40 -1 0 20"
  "obj 0 111 300 100 40 -1 100 20"
  "obj 0 112 300 60 30 -1 100 20"
  "obj 1 121 200 80 30 -1 100 20"
  "obj 2 131 150 70 30 -1 100 20"
  "obj 3 141 300 90 40 -1 100 20"
  "obj 4 151 150 50 30 -1 100 20"
  "obj 5 191 200 70 40 -1 100 20"
  "obj 6 192 300 70 40 -1 100 20"
  "obj 7 193 150 70 40 -1 100 20"
  "obj -1 161 400 70 50 -1 50 20"
  "obj -1 162 400 100 100 -1 50 20"
  "obj -1 163 200 70 10 -1 50 20"
  "obj -1 171 300 70 60 2000 50 20"
  "obj2 -1 181 200 70 50 -1 50 20"
  "obj 8 201 300 70 40 -1 100 0 0"
  "obj 8 202 300 70 40 -1 100 20 60"
  "obj 0 211 300 70 40 -1 100 0 60"
  "obj 1 212 200 70 40 -1 100 0 60"
  "obj 3 213 300 90 40 -1 100 0 60"
  "obj 5 214 300 70 40 -1 100 0 60"
  "obj 6 215 300 70 40 -1 100 0 60"
  "obj 7 216 100 70 40 -1 100 0 60"
  "obj -1 217 400 70 50 -1 100 20 50"
  "obj2 -1 218 200 70 50 -1 100 0 50"
  "obj 0 301 400 70 60 -1 100 0 0 20"
  "obj 0 302 400 100 100 -1 100 0 0 200"
  "obj 1 303 300 60 60 -1 100 20 20 50"
  "obj 3 304 400 90 60 -1 100 0 0 50"
  "obj 5 305 300 70 60 -1 100 0 20 50"
  "obj 6 306 300 70 60 -1 100 0 0 50"
  "obj 7 307 150 70 60 -1 100 0 0 50"
  "obj 8 308 400 70 60 -1 100 20 30 100"
  "obj -1 309 500 70 60 -1 80 20 20 50"
  "obj -1 310 300 70 60 2000 100 20 0 50"
  "obj2 -1 311 300 70 60 -1 100 20 20 50"
  "obj 0 401 250 100 40 -1 0 20 0 0 100"
  "obj 0 402 120 70 40 -1 100 20 20 50 100"
  "obj 3 403 150 90 40 -1 50 0 20 50 100"
  "obj 5 404 100 70 40 -1 50 0 20 50 100"
  "obj 6 405 100 70 40 -1 50 0 20 0 100"
  "obj 1 406 150 70 40 -1 50 0 20 50 100"
  "obj 7 407 100 70 40 -1 50 0 20 50 100"
  "obj 4 408 150 50 30 -1 50 0 0 0 100"
  "obj 2 409 150 70 30 -1 50 0 0 0 100"
  "obj 8 410 120 70 40 -1 100 20 60 100 100"
  "obj 8 413 150 100 60 -1 100 0 0 0 100"
  "obj -1 411 200 70 60 2000 50 20 20 50 50"
  "obj2 -1 412 150 70 50 -1 50 20 20 50 50"
)

# With BENCH_STOP_ON_FAIL=1 (a faulted copy of the mutant runner) no run
# starts after the first that fails. The short runs of modes 6 and 4, whose
# centers reach the clamps of the start point, and the shortest mixed-mode
# run of five to eight streams go first, and the others follow in their
# usual order.
stop_on_fail="${BENCH_STOP_ON_FAIL:-0}"
if [ "${stop_on_fail}" = 1 ]; then
  echo "tse: stopping at the first failing run"
  first=(405 408 412 92 51)
  declare -A taken
  ordered=()
  for wanted in "${first[@]}" all; do
    for run in "${runs[@]}"; do
      read -r _ _ seed _ <<<"${run}"
      [ -z "${taken[${seed}]:-}" ] || continue
      if [ "${wanted}" = all ] || [ "${wanted}" = "${seed}" ]; then
        ordered+=("${run}")
        taken[${seed}]=1
      fi
    done
  done
  runs=("${ordered[@]}")
fi

total_pass=0
total_fail=0
not_run=0
for run in "${runs[@]}"; do
  read -r bench mode seed loads ready rate reset soft stray target yield deep <<<"${run}"
  if [ "${stop_on_fail}" = 1 ] && [ "${total_fail}" -gt 0 ]; then
    echo "mode ${mode} seed ${seed}: not run"
    not_run=$((not_run + 1))
    continue
  fi
  bench_ready "${bench}"
  log="${build}/run_${bench}_m${mode}_s${seed}.log"
  "${build}/${bench}/tb_tse" +mode="${mode}" +seed="${seed}" +loads="${loads}" \
    +ready="${ready}" +rate="${rate}" +reset_at="${reset}" +soft="${soft}" +stray="${stray}" \
    +target="${target:-0}" +yield="${yield:-0}" +deep="${deep:-0}" >"${log}" 2>&1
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
  grep -E '^tse: seed|^tse: results of|^tse: yield|^tse_ref: [0-9]+ threshold|^tse_ref: phases|^tse_ref: above' "${log}"
  if [ "${fail}" -ne 0 ]; then
    grep -E 'tse:|tse_ref|Assertion|%Error|  (got|expected|load|entry)' "${log}" | head -n 30
  fi
  total_pass=$((total_pass + pass))
  total_fail=$((total_fail + fail))
done

if [ "${not_run}" -eq 0 ]; then
  echo "${total_pass} passed, ${total_fail} failed"
else
  echo "${total_pass} passed, ${total_fail} failed, ${not_run} runs not run"
fi
[ "${total_fail}" -eq 0 ]
