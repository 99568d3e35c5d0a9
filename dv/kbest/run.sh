#!/usr/bin/env bash
# ============================================================================
# run.sh : Builds and runs the K-best lane unit bench with Verilator
# ============================================================================
set -u
cd "$(dirname "$0")/../.."

build="${KBEST_BUILD:-build/kbest}"
ref=dv/kbest/kbest_ref.py
source dv/bench_run.sh kbest || exit 1

# ============================================================================
# Reference against itself
# ============================================================================

python3 "$ref" selftest --seed "$seed" --count 1200 >"$build/selftest.log" 2>&1
status=$?
tail -n 1 "$build/selftest.log"
record "reference self-check" $status

# ============================================================================
# Vectors
# ============================================================================

# Sets: seed offset, load count, kind of load and label tables
declare -A set_seed set_count set_kind set_labels
while read -r name offset count kind labels; do
  set_seed[$name]=$offset
  set_count[$name]=$count
  set_kind[$name]=$kind
  set_labels[$name]=$labels
done <<'EOF'
exhaustive   0  600  small     random
random       1  800  mixed     random
rate         2  800  rayleigh  gray
ties         3  500  ties      random
singular     4  500  singular  any
extreme      5  500  extreme   random
overrange    6  300  overrange gray
reset        7  500  mixed     random
wrap         8  400  mixed     gray
lanes_rate   9  1200 mixed     random
lanes_random 10 800  mixed     gray
EOF

# SET
gen() {
  python3 "$ref" gen "$build/$1" --seed $((seed + set_seed[$1])) --count "${set_count[$1]}" \
    --kind "${set_kind[$1]}" --labels "${set_labels[$1]}" >"$build/$1.gen.log" 2>&1 ||
    echo "$1" >>"$build/gen.status"
}

rm -f "$build/gen.status"
sets=("${!set_seed[@]}")
for ((i = 0; i < ${#sets[@]}; i += 2)); do
  gen "${sets[i]}" &
  [ $((i + 1)) -lt ${#sets[@]} ] && gen "${sets[i + 1]}"
  wait
done
gen_status=0
[ -f "$build/gen.status" ] && gen_status=1 && cat "$build/gen.status"
record "vector generation" $gen_status

folders=()
for name in "${sets[@]}"; do folders+=("$build/$name"); done
python3 "$ref" cover "${folders[@]}" >"$build/cover.log" 2>&1
record "stimulus coverage" $?
cat "$build/cover.log"

# ============================================================================
# Builds
# ============================================================================

# The reduced build has one lane and the default build three, and the
# replay build puts a replay of the expected results in place of the lanes,
# so that the bench can be checked on its own. A build is skipped when the
# stamp of its command and sources is unchanged, and each is made when its
# first run comes, so that a run that stops at its first failure builds
# only what it used.
declare -A built

# NAME DEFINES [SOURCE]
kb_build() {
  local name="$1" defines="$2"
  local folder="$build/$name"
  local sources=("$rtl/sit_pkg.sv" ${3:+"$3"} dv/kbest/tb_kbest.sv)
  local options
  read -ra options <<<"$defines"
  local command=(verilator --binary --timing --assert -j "${BUILD_JOBS:-2}" -O2
    -Wno-fatal -Wno-lint -Wno-style "${options[@]}" -y "$rtl" -y "$rtl/common" -y dv/macros --top-module tb_kbest -Mdir "$folder"
    -o tb_kbest -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" "${sources[@]}")
  local stamp
  stamp="$( (echo "${command[*]}"
    cat dv/kbest/*.sv "$rtl"/sit_pkg.sv "$rtl"/sit_kbest*.sv "$rtl"/common/*.sv) |
    md5sum | cut -d' ' -f1)"
  if [ -x "$folder/tb_kbest" ] && [ "$(cat "$folder.stamp" 2>/dev/null)" = "$stamp" ]; then
    echo "kbest: build $name is up to date"
    built[$name]=0
    record "bench build $name" 0
    return
  fi
  rm -f "$folder.stamp"
  "${command[@]}" >"$folder.log" 2>&1
  built[$name]=$?
  record "bench build $name" "${built[$name]}"
  if [ "${built[$name]}" -ne 0 ]; then
    grep -E "%Error" "$folder.log" | head -n 10
  else
    echo "$stamp" >"$folder.stamp"
  fi
}

# NAME
need_build() {
  [ -n "${built[$1]+set}" ] && return
  case "$1" in
    replay) kb_build replay "-DKB_SMALL -DKB_DUT=tb_kbest_replay" dv/kbest/tb_kbest_replay.sv ;;
    small) kb_build small -DKB_SMALL ;;
    full) kb_build full "" ;;
  esac
}

# ============================================================================
# Runs
# ============================================================================

# NAME BUILD SET OPTIONS...; a run on a build that failed, or on a set that
# could not be made, counts as failed
kb_run() {
  local name="$1" bench="$2" set="$3"
  shift 3
  stopped "$name" && return
  need_build "$bench"
  if [ "${built[$bench]}" -ne 0 ]; then
    echo "$name: bench $bench was not built"
    record "$name" 1
    return
  fi
  if grep -qx "$set" "$build/gen.status" 2>/dev/null || [ ! -f "$build/$set/loads.hex" ]; then
    echo "$name: set $set was not made"
    record "$name" 1
    return
  fi
  run_case "$name" "summary" "differs|valid|lane_free|watchdog|not taken in time|Assertion|%Error|expected" \
    "$build/$bench/tb_kbest" +verilator+seed+"$seed" +dir="$build/$set" \
    +got="$build/$set/got.txt" "$@"
}

kb_run exhaustive small exhaustive +mode=random +load_pct=60 +ready_pct=70
kb_run random small random +mode=random +load_pct=40 +ready_pct=50
kb_run rate small rate +mode=rate +ready_pct=100
kb_run ties small ties +mode=rate +ready_pct=80
kb_run singular small singular +mode=random +load_pct=80 +ready_pct=60
kb_run extreme small extreme +mode=rate +ready_pct=100
kb_run overrange small overrange +mode=random +load_pct=70 +ready_pct=70
kb_run hold small random +mode=random +load_pct=50 +ready_delay=9
kb_run reset small reset +mode=random +load_pct=70 +ready_pct=50 +resets=3
# Resets at every phase of the lane schedule: a schedule line holds the cycle
# and the lane of a load, or lane 9 for a reset, and cycles count again from
# each reset. Then resets while a result is offered, and loads after them.
{
  for phase in $(seq 0 31); do printf '1 0\n%d 9\n' $((90 + phase)); done
  for offer in 1344 1345 1346 1347 1348 1349; do printf '1 0\n17 0\n%d 9\n' "$offer"; done
  printf '1 0\n20 0\n'
} >"$build/reset_sweep.txt"
{
  for phase in $(seq 0 15); do printf '1 0\n2 1\n3 2\n%d 9\n' $((90 + phase)); done
  printf '1 0\n2 1\n3 2\n'
} >"$build/reset_sweep_lanes.txt"
kb_run reset_sweep small reset +schedule="$build/reset_sweep.txt"
kb_run wrap small wrap +mode=rate +ready_pct=60 +offset=fffff000
kb_run lanes_rate full lanes_rate +mode=rate +ready_pct=100
kb_run lanes_random full lanes_random +mode=random +load_pct=60 +ready_pct=40 +resets=1
kb_run reset_sweep_lanes full lanes_random +schedule="$build/reset_sweep_lanes.txt"

# The bench checks itself against a replay of the expected results, which
# must pass, and against replays with a fault, each of which must fail
kb_run bench_check replay reset +mode=random +load_pct=70 +ready_pct=50 +resets=3
for fault in 1 2 3 4 5; do
  name="bench_catches_fault_$fault"
  stopped "$name" && continue
  need_build replay
  if [ "${built[replay]}" -eq 0 ] && [ -f "$build/reset/loads.hex" ]; then
    "$build/replay/tb_kbest" +verilator+seed+"$seed" +dir="$build/reset" +mode=random +load_pct=70 \
      +ready_pct=50 +resets=3 +replay_fault=$fault >"$build/$name.log" 2>&1
    grep -q "TEST FAILED" "$build/$name.log"
    record "$name" $?
  else
    record "$name" 1
  fi
done

finish
