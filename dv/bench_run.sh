# ============================================================================
# bench_run.sh : Build, run and tally steps of the unit benches
# ============================================================================
#
# Sourced by a unit bench with its name as the argument, after it has set
# build.

bench="$1"
rtl="${RTL_DIR:-rtl}"
seed="${SEED:-1}"
stop_on_fail="${BENCH_STOP_ON_FAIL:-0}"
passed=0
failed=0
not_run=0
mkdir -p "$build"

# With BENCH_STOP_ON_FAIL=1 (a faulted copy of the mutant runner) no run
# starts once a check has failed. The build still runs, so that a copy that
# does not build is reported as such and not as a failed run.
[ "$stop_on_fail" = 1 ] && echo "${bench}: stopping at the first failing run"

# NAME STATUS
record() {
  if [ "$2" -eq 0 ]; then
    echo "PASS $1"
    passed=$((passed + 1))
  else
    echo "FAIL $1"
    failed=$((failed + 1))
  fi
}

# NAME; true, with NAME counted as not run, once a check has failed under
# BENCH_STOP_ON_FAIL
stopped() {
  [ "$stop_on_fail" = 1 ] && [ "$failed" -gt 0 ] || return 1
  echo "NOT RUN $1"
  not_run=$((not_run + 1))
}

finish() {
  local line="${bench}: ${passed} passed, ${failed} failed"
  [ "$not_run" -eq 0 ] || line+=", ${not_run} not run"
  echo "$line"
  [ "$failed" -eq 0 ]
  exit $?
}

# TOP SOURCES..., giving $build/obj/TOP. The C++ is compiled at -O1 and its
# initial code at -O0, as the engine bench is: the QR bench's runs take
# seconds, and at -O2 its build took 1.4 times the processor time.
build_bench() {
  local top="$1"
  shift
  verilator --binary --timing --assert -O2 -Wno-fatal -Wno-lint -Wno-style \
    --top-module "$top" -Mdir "$build/obj" -o "$top" \
    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
    "$@" >"$build/build.log" 2>&1
  local status=$?
  record "bench build" $status
  if [ "$status" -ne 0 ]; then
    tail -n 30 "$build/build.log"
    finish
  fi
}

# NAME SUMMARY ERRORS COMMAND...
# A run passes only when COMMAND exits 0 and its log holds TEST PASSED.
run_case() {
  local name="$1" summary="$2" errors="$3"
  shift 3
  stopped "$name" && return
  local log="$build/$name.log"
  "$@" >"$log" 2>&1
  local status=$?
  grep -E "^(${summary}):" "$log" | sed -E "s/^(${summary}):/${name}:/"
  if [ "$status" -ne 0 ] || ! grep -q "TEST PASSED" "$log"; then
    grep -E "$errors" "$log" | head -n 10
    record "$name" 1
  else
    record "$name" 0
  fi
}
