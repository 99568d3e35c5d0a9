#!/usr/bin/env bash
# ============================================================================
# run.sh : Runs each deliberate test bug against its test
# ============================================================================
#
# Usage: dv/mutants/run.sh SIMULATOR [--record] [ID...]
#   Each row of dv/mutants/mutants.tsv is applied to its own copy of rtl/ in
#   build/mutants/<id>/ and run against the test named in the row: a
#   top-level test of dv/tests/tests.list, or the unit benches tse, qrd and
#   kbest.
#   The product RTL is never changed. Every test also runs once on an
#   unchanged copy, and a row only counts as killed when that run passes.
#   --record writes the results into the table's result column. JOBS sets
#   how many runs go at once (default: the number of processors),
#   TIME_LIMIT the wall-clock limit of one run in seconds (default 3000).
#   MUTANT_TABLE and MUTANT_BUILD name another table and build folder.
#   MUTANT_BASE_LOGS names the log folder of a run of dv/run_all.sh that
#   runs beside this one on the same tree (continuous integration): the
#   unchanged unit benches are then not run again here, and their
#   outcome is read from that run's logs once it has written them.
#   On a faulted copy the unit benches stop at their first failing run
#   (BENCH_STOP_ON_FAIL), and the unchanged copy runs them in full. The
#   K-best bench builds with one job (BUILD_JOBS=1), as in the suite run.
#   A row whose test is eqy:NAME is a fault shown equivalent: eqy compares
#   the unchanged RTL with the copy using dv/mutants/NAME.eqy, under its own
#   limit EQY_TIME_LIMIT (default 2400 s), and the row passes when the proof
#   completes. A row whose test is same:NAME is a fault that synthesis folds
#   away: dv/mutants/NAME.ys writes the optimized netlist of the unchanged
#   RTL and of the copy, under the same limit, and the row passes when the
#   two netlists are identical. A row whose test is formal:NAME is a fault
#   that acts only in a state which the proof NAME of dv/formal/run.sh shows
#   unreachable in the unchanged RTL under the interface rules; the proof
#   runs under the same limit, and the row passes when it holds.
set -u
cd "$(dirname "$0")/../.."

sim="${1:?simulator name needed}"
shift
record=0
if [ "${1:-}" = "--record" ]; then
  record=1
  shift
fi
only=("$@")

table="${MUTANT_TABLE:-dv/mutants/mutants.tsv}"
build="${MUTANT_BUILD:-build/mutants}"
jobs_max="${JOBS:-$(nproc)}"
[ "$jobs_max" -ge 1 ] || jobs_max=1
time_limit="${TIME_LIMIT:-3000}"
eqy_time_limit="${EQY_TIME_LIMIT:-2400}"
mkdir -p "$build"
build="$(cd "$build" && pwd)"

# ============================================================================
# Table
# ============================================================================

# One line per row: id, file, line, test, and 1 for a waived row or 2 for
# an open survivor, whose missing test is a known issue
rows=$(python3 - "$table" <<'EOF'
import csv
import sys

with open(sys.argv[1]) as handle:
    body = [line for line in handle if not line.startswith("#")]
for row in csv.DictReader(body, delimiter="\t", quoting=csv.QUOTE_NONE):
    waived = 1 if row["result"].startswith("waived") else 0
    if row["result"].startswith("open"):
        waived = 2
    print(row["id"], row["file"], row["line"], row["test"], waived)
EOF
)
if [ -z "$rows" ]; then
  echo "mutants: table $table is missing or empty"
  echo "0 passed, 1 failed"
  exit 1
fi

ids=()
declare -A file_of line_of test_of waived_of
while read -r id file line test waived; do
  if [ "${#only[@]}" -gt 0 ]; then
    match=0
    for o in "${only[@]}"; do [ "$o" = "$id" ] && match=1; done
    [ "$match" -eq 1 ] || continue
  fi
  ids+=("$id")
  file_of[$id]="$file"
  line_of[$id]="$line"
  test_of[$id]="$test"
  waived_of[$id]="$waived"
done <<<"$rows"

waivers=$(echo "$rows" | awk '$5 == 1' | wc -l)

# ============================================================================
# Copy and fault
# ============================================================================

# Copies rtl/ into DIR/rtl with a file list, then applies row ID (none for
# the unchanged copy). A row whose line has moved is applied where its old
# text occurs exactly once, with runs of blanks compared as one, and DIR/moved
# names that line. Returns 1 when the old text is not in the file and 2 when
# it occurs more than once away from the row's line.
prepare() {
  local id="$1" dir="$2"
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"
  sed "s#^rtl/#$dir/rtl/#" rtl/sit.f >"$dir/sit.f"
  [ "$id" = "none" ] && return 0
  python3 - "$table" "$id" "$dir" >"$dir/moved" <<'EOF'
import csv
import sys

table, wanted, folder = sys.argv[1:]
with open(table) as handle:
    body = [line for line in handle if not line.startswith("#")]
row = next(r for r in csv.DictReader(body, delimiter="\t", quoting=csv.QUOTE_NONE)
           if r["id"] == wanted)
path = f"{folder}/{row['file']}"
try:
    lines = open(path).read().split("\n")
except FileNotFoundError:
    sys.exit(1)


def normal(text):
    return " ".join(text.split())


number = int(row["line"]) - 1
if number >= len(lines) or normal(lines[number]) != normal(row["old"]):
    found = [index for index, text in enumerate(lines) if normal(text) == normal(row["old"])]
    if not found:
        sys.exit(1)
    if len(found) > 1:
        print(" ".join(str(index + 1) for index in found))
        sys.exit(2)
    number = found[0]
    print(number + 1)
text = lines[number]
lines[number] = text[:len(text) - len(text.lstrip())] + row["new"]
open(path, "w").write("\n".join(lines))
EOF
}

# ============================================================================
# One run
# ============================================================================

# Line of a unit bench log that tells its build failed
declare -A bench_build_failed=(
  [tse]="^tse: (build .* failed|no engine module)"
  [qrd]="^FAIL bench build"
  [kbest]="^FAIL bench build"
)

# Outcome of a unit bench run: TEST TIMED_OUT STATUS LOG
bench_outcome() {
  if [ "$2" -eq 1 ]; then
    echo "time-out"
  elif grep -Eq "${bench_build_failed[$1]}" "$4"; then
    echo "no build"
  elif [ "$3" -eq 0 ]; then
    echo "pass"
  else
    echo "fail"
  fi
}

# DIR TEST STOP; runs TEST on the copy in DIR and writes one of pass, fail,
# no build, time-out, equivalent or not equivalent into DIR/outcome and the
# log name into DIR/log_name. With STOP 1 a unit bench stops at its first
# failing run, which is enough to kill a row. The unchanged copy runs with
# STOP 0, so that its outcome covers every run.
run_one() {
  local dir="$1" test="$2" stop="$3"
  local log status outcome
  local began=$SECONDS
  case "$test" in
    eqy:*)
      log="$dir/eqy.log"
      sed -e "s#@GOLD@#$PWD/rtl#g" -e "s#@GATE@#$dir/rtl#g" \
        -e "s#@MACROS@#$PWD/dv/macros#g" -e "s#@WRAPPER@#$PWD/dv/mutants/${test#eqy:}.sv#g" \
        "dv/mutants/${test#eqy:}.eqy" >"$dir/${test#eqy:}.eqy"
      (cd "$dir" && timeout "$eqy_time_limit" eqy -f -j 1 "${test#eqy:}.eqy") >"$log" 2>&1
      status=$?
      if [ "$status" -eq 124 ]; then
        outcome="time-out"
      elif grep -q "Reading sources failed" "$log"; then
        outcome="no build"
      elif [ "$status" -eq 0 ] && grep -q "DONE (PASS" "$log"; then
        outcome="equivalent"
      else
        outcome="not equivalent"
      fi
      ;;
    formal:*)
      log="$dir/formal.log"
      FORMAL_BUILD="$dir/formal" FORMAL_JOBS=1 LIMIT="$eqy_time_limit" \
        bash dv/formal/run.sh "${test#formal:}" >"$log" 2>&1
      status=$?
      if grep -Eq "^${test#formal:} .* PASS$" "$log" && [ "$status" -eq 0 ]; then
        outcome="unreachable"
      elif grep -q "time-out" "$log"; then
        outcome="time-out"
      else
        outcome="not proved unreachable"
      fi
      ;;
    same:*)
      log="$dir/same.log"
      : >"$log"
      status=0
      local pids=() pid
      for side in gold gate; do
        local source="$PWD/rtl"
        [ "$side" = "gate" ] && source="$dir/rtl"
        sed -e "s#@RTL@#$source#g" -e "s#@OUT@#$dir/${side}.v#g" \
          "dv/mutants/${test#same:}.ys" >"$dir/${side}.ys"
        timeout "$eqy_time_limit" yosys -q -l "$dir/${side}.log" "$dir/${side}.ys" >>"$log" 2>&1 &
        pids+=($!)
      done
      for pid in "${pids[@]}"; do
        wait "$pid" || status=1
      done
      if [ "$status" -ne 0 ]; then
        outcome="no build"
      elif cmp -s "$dir/gold.v" "$dir/gate.v"; then
        outcome="same netlist"
      else
        outcome="not equivalent"
      fi
      ;;
    tse)
      log="$dir/tse.log"
      BENCH_STOP_ON_FAIL="$stop" RTL_DIR="$dir/rtl" TSE_BUILD="$dir/tse" \
        timeout "$time_limit" bash dv/tse/run.sh >"$log" 2>&1
      status=$?
      outcome=$(bench_outcome tse "$((status == 124))" "$status" "$log")
      ;;
    qrd)
      log="$dir/qrd.log"
      BENCH_STOP_ON_FAIL="$stop" RTL_DIR="$dir/rtl" QRD_BUILD="$dir/qrd" \
        timeout "$time_limit" bash dv/qrd/run.sh >"$log" 2>&1
      status=$?
      outcome=$(bench_outcome qrd "$((status == 124))" "$status" "$log")
      ;;
    kbest)
      log="$dir/kbest.log"
      BENCH_STOP_ON_FAIL="$stop" RTL_DIR="$dir/rtl" KBEST_BUILD="$dir/kbest" BUILD_JOBS=1 \
        timeout "$time_limit" bash dv/kbest/run.sh >"$log" 2>&1
      status=$?
      outcome=$(bench_outcome kbest "$((status == 124))" "$status" "$log")
      ;;
    *)
      log="$dir/tb/${test}.log"
      RTL_F="$dir/sit.f" TB_BUILD="$dir/tb" MODEL_BUILD="$model_build" JOBS=1 \
        timeout "$time_limit" bash dv/run_tests.sh "$sim" "$test" >"$dir/run.log" 2>&1
      status=$?
      if [ "$status" -eq 124 ] || grep -q "wall-clock time-out" "$dir/run.log"; then
        outcome="time-out"
      elif ! grep -q "^test ${test%%@*}, " "$log" 2>/dev/null; then
        # The bench never started, so the copy did not build
        outcome="no build"
      elif [ "$status" -eq 0 ]; then
        outcome="pass"
      else
        outcome="fail"
      fi
      ;;
  esac
  echo "$outcome" >"$dir/outcome"
  echo "$log" >"$dir/log_name"
  echo "$((SECONDS - began))" >"$dir/seconds"
}

run_mutant() {
  local id="$1"
  local dir="$build/$id"
  prepare "$id" "$dir"
  case $? in
    0) ;;
    2)
      echo "line ambiguous, old text on lines $(cat "$dir/moved")" >"$dir/outcome"
      rm -f "$dir/moved"
      return
      ;;
    *)
      echo "line gone" >"$dir/outcome"
      rm -f "$dir/moved"
      return
      ;;
  esac
  run_one "$dir" "${test_of[$id]}" 1
}

run_base() {
  local test="$1"
  local dir="$build/base_${test//@/_}"
  prepare none "$dir"
  run_one "$dir" "$test" 0
}

# ============================================================================
# Processor slots shared with the other suites of a CI run
# ============================================================================

# Under CI_SLOTS every run holds one slot per processor it uses
# (dv/ci_slots.sh), and the runners it calls take no slot of their own
source dv/ci_slots.sh

# ============================================================================
# Runs
# ============================================================================

start=$(date +%s)
declare -A tests_wanted
for id in "${ids[@]}"; do tests_wanted[${test_of[$id]}]=1; done

# The unit benches and the equivalence checks run longest, so they start
# first, the longest kind first. A proof needs no run on the unchanged copy,
# and neither does a unit bench that the suite run beside this one already
# runs on the same RTL.
base_logs="${MUTANT_BASE_LOGS:-}"
order=()
for pass in tse same eqy kbest qrd short; do
  for test in "${!tests_wanted[@]}"; do
    case "$test" in eqy:* | same:* | formal:*) continue ;; tse | qrd | kbest) kind="$test" ;; *) kind=short ;; esac
    [ -n "$base_logs" ] && [ "$kind" != "short" ] && continue
    [ "$kind" = "$pass" ] && order+=("base:$test")
  done
  for id in "${ids[@]}"; do
    case "${test_of[$id]}" in
      eqy:* | formal:*) kind=eqy ;;
      same:*) kind=same ;;
      tse | qrd | kbest) kind="${test_of[$id]}" ;;
      *) kind=short ;;
    esac
    [ "$kind" = "$pass" ] && order+=("row:$id")
  done
done

# The reference model does not change with the RTL, so it is built once
# for every run on a copy
model_build="$build/model"
case "$model_build" in
  /*) ;;
  *) model_build="$PWD/$model_build" ;;
esac
mkdir -p "$model_build"
rm -f "$model_build/built"
if make -C dv/model -j "$jobs_max" BUILD="$model_build" "$model_build/libsit_model.so" \
    "$model_build/libsit_model.a" "$model_build/sit_model_graceful" \
    >"$model_build/build.log" 2>&1; then
  echo ok >"$model_build/built"
else
  echo failed >"$model_build/built"
fi

# A same:NAME row runs its two syntheses at once, and a formal:NAME row the
# base case and induction step of its proof, so each asks for two slots
for item in "${order[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs_max" ]; do wait -n; done
  slots=1
  case "$item" in row:*) case "${test_of[${item#row:}]}" in same:* | formal:*) slots=2 ;; esac ;; esac
  take_slots "$slots"
  case "$item" in
    base:*) (unset CI_SLOTS && run_base "${item#base:}") & ;;
    row:*) (unset CI_SLOTS && run_mutant "${item#row:}") & ;;
  esac
  drop_slots
done
wait

# Outcome of each unit bench on the unchanged RTL from the suite logs, by the
# same rules as run_one, with the wall-clock limit of a run here. The wait
# holds no slot.
if [ -n "$base_logs" ]; then
  for test in "${!tests_wanted[@]}"; do
    case "$test" in tse | qrd | kbest) ;; *) continue ;; esac
    base_dir="$build/base_${test}"
    rm -rf "$base_dir"
    mkdir -p "$base_dir"
    waited=0
    # run_all.sh writes the seconds after the status
    while [ ! -f "$base_logs/${test}.seconds" ] && [ "$waited" -lt "$((2 * time_limit))" ]; do
      sleep 10
      waited=$((waited + 10))
    done
    log="$base_logs/${test}.log"
    status=$(cat "$base_logs/${test}.status" 2>/dev/null)
    seconds=$(cat "$base_logs/${test}.seconds" 2>/dev/null || echo 0)
    if [ -z "$status" ]; then
      outcome="no result in $base_logs after ${waited} s"
    else
      outcome=$(bench_outcome "$test" "$((seconds > time_limit))" "$status" "$log")
    fi
    echo "$outcome" >"$base_dir/outcome"
    echo "$log" >"$base_dir/log_name"
    echo "mutants: unchanged $test bench from $log: $outcome"
  done
fi

# ============================================================================
# Results, one line per row in table order
# ============================================================================

passed=0
failed=0
waived=0
open=0
results="$build/results.tsv"
: >"$results"
for id in "${ids[@]}"; do
  test="${test_of[$id]}"
  base_dir="$build/base_${test//@/_}"
  base=$(cat "$base_dir/outcome" 2>/dev/null)
  outcome=$(cat "$build/$id/outcome" 2>/dev/null)
  case "$outcome" in
    fail)
      if [ "$base" = "pass" ]; then
        result="killed by $test"
      else
        result="not judged, $test fails on the unchanged RTL (${base:-no result})"
      fi
      ;;
    pass) result="survived" ;;
    equivalent) result="equivalent, proved by eqy" ;;
    unreachable) result="equivalent, its fault condition unreachable by proof ${test#formal:}" ;;
    "same netlist") result="equivalent, same optimized netlist" ;;
    "not equivalent") result="not proved equivalent by eqy" ;;
    "") result="no result" ;;
    *) result="$outcome" ;;
  esac
  status="FAIL"
  if [ "${result%% *}" = "killed" ] || [ "${result%%,*}" = "equivalent" ]; then
    status="PASS"
    passed=$((passed + 1))
  elif [ "$result" = "survived" ] && [ "${waived_of[$id]}" = "1" ]; then
    status="WAIVED"
    waived=$((waived + 1))
  elif [ "$result" = "survived" ] && [ "${waived_of[$id]}" = "2" ]; then
    status="OPEN"
    open=$((open + 1))
  else
    failed=$((failed + 1))
  fi
  moved=$(cat "$build/$id/moved" 2>/dev/null)
  seconds=$(cat "$build/$id/seconds" 2>/dev/null)
  printf '%-6s %3s  %-28s %-14s %s%s%s\n' "$status" "$id" \
    "${file_of[$id]#rtl/}:${line_of[$id]}" "$test" "$result" "${moved:+ (line now $moved)}" \
    "${seconds:+, $seconds s}"
  printf '%s\t%s\n' "$id" "$result" >>"$results"
done

if [ "$waivers" -gt 2 ]; then
  echo "mutants: $waivers rows are waived, at most two are allowed"
  failed=$((failed + 1))
fi

if [ "$record" -eq 1 ]; then
  python3 - "$table" "$results" <<'EOF'
import csv
import sys

table, results = sys.argv[1:]
found = dict(line.rstrip("\n").split("\t") for line in open(results) if line.strip())
with open(table) as handle:
    lines = handle.readlines()
header = [line for line in lines if line.startswith("#")]
body = [line for line in lines if not line.startswith("#")]
reader = csv.DictReader(body, delimiter="\t", quoting=csv.QUOTE_NONE)
rows = list(reader)
for row in rows:
    if row["id"] in found:
        result = found[row["id"]]
        if result == "survived" and row["result"].startswith(("waived", "open")):
            continue
        row["result"] = result
with open(table, "w", newline="") as handle:
    handle.writelines(header)
    writer = csv.DictWriter(handle, fieldnames=reader.fieldnames, delimiter="\t",
                            lineterminator="\n", quoting=csv.QUOTE_NONE, quotechar=None)
    writer.writeheader()
    writer.writerows(rows)
EOF
fi

for test in "${!tests_wanted[@]}"; do
  seconds=$(cat "$build/base_${test//@/_}/seconds" 2>/dev/null) || continue
  echo "mutants: unchanged copy of $test, ${seconds} s"
done
echo "mutants: $(($(date +%s) - start)) s with $jobs_max runs at once"
echo "${passed} passed, ${failed} failed, ${waived} waived, ${open} open"
[ "$failed" -eq 0 ]
