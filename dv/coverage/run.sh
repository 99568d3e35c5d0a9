#!/usr/bin/env bash
# ============================================================================
# run.sh : Line, branch and cover point coverage of the top-level tests
# ============================================================================
#
# Usage: dv/coverage/run.sh [TEST...]
#   Builds the bench with line and user coverage for every configuration in
#   the test list, runs the tests (all, or the named ones) into one database
#   each, merges the databases of the passing tests and prints the figures.
#   JOBS sets how many tests run at once (default: the number of processors).
#   REUSE_BUILD=1 runs on the builds of the previous run where they exist.
set -u
cd "$(dirname "$0")/../.."

only=("$@")
list="dv/tests/tests.list"
build="build/coverage"
exclusions="dv/coverage/exclusions.txt"
verilator_cmd="${VERILATOR:-verilator}"
jobs_max="${JOBS:-$(nproc)}"
mkdir -p "$build/dat" "$build/logs"

passed=0
failed=0

check() {
  if [ "$2" -eq 0 ]; then
    passed=$((passed + 1))
  else
    echo "FAIL $1"
    failed=$((failed + 1))
  fi
}

finish() {
  echo "coverage run time ${SECONDS} s"
  echo "coverage: ${passed} passed, ${failed} failed"
  [ "$failed" -eq 0 ]
  exit $?
}

# ============================================================================
# Test list
# ============================================================================

# Tests that fail against the reference model and are kept out of the
# top-level list until the cause is resolved run here as well, and count as
# failures while they fail
known="dv/coverage/known_failures.list"

names=()
declare -A cfg_of seed_of options_of known_of
for file in "$list" "$known"; do
  if [ ! -f "$file" ]; then
    echo "test list $file is missing"
    check "test list $file" 1
    continue
  fi
  while read -r name cfg seed options; do
    case "$name" in
      '' | \#*) continue ;;
    esac
    if [ "${#only[@]}" -gt 0 ]; then
      match=0
      for o in "${only[@]}"; do [ "$o" = "$name" ] && match=1; done
      [ "$match" -eq 1 ] || continue
    fi
    names+=("$name")
    cfg_of[$name]="$cfg"
    seed_of[$name]="$seed"
    options_of[$name]="$options"
    [ "$file" = "$known" ] && known_of[$name]=1
  done <"$file"
done

if [ "${#names[@]}" -eq 0 ]; then
  echo "no test selected from $list"
  check "test selection" 1
  finish
fi

# ============================================================================
# Builds, one per configuration
# ============================================================================

model=()
for f in dv/model/*.cc; do
  case "$f" in
    *selftest*) ;;
    *) model+=("$PWD/$f") ;;
  esac
done
macros=(dv/macros/*.sv)
[ -e "${macros[0]}" ] || macros=()

# Functions are split small because the settle function of the instrumented
# bench takes over half an hour to compile in one piece.
build_config() {
  local cfg="$1"
  local dir="$build/$cfg"
  local defines=()
  [ "$cfg" = "small" ] && defines=(-DSIT_CFG_SMALL)
  mkdir -p "$dir"
  rm -f "$dir/built"
  if [ "${REUSE_BUILD:-0}" = "1" ] && [ -x "$dir/obj/Vtb" ]; then
    echo "reusing the build in $dir/obj" >"$dir/build.log"
    echo ok >"$dir/built"
    return
  fi
  if $verilator_cmd --binary --timing --assert -j 0 --timescale 1ns/1ps \
      --coverage-line --coverage-user --output-split-cfuncs 300 \
      -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
      "${defines[@]}" --top-module tb -Mdir "$dir/obj" \
      -CFLAGS -O2 -CFLAGS "-I$PWD/dv/model" \
      -f rtl/sit.f "${macros[@]}" -f dv/tb/tb.f "${model[@]}" \
      >"$dir/build.log" 2>&1; then
    echo ok >"$dir/built"
  else
    echo failed >"$dir/built"
  fi
}

declare -A wanted
for name in "${names[@]}"; do wanted[${cfg_of[$name]}]=1; done
for cfg in "${!wanted[@]}"; do
  build_config "$cfg" &
done

# The report reads the sources that were built, not the tree of later edits
if [ "${REUSE_BUILD:-0}" != "1" ] || [ ! -d "$build/src/rtl" ]; then
  rm -rf "$build/src"
  mkdir -p "$build/src"
  cp -r rtl "$build/src/rtl"
fi
wait
for cfg in "${!wanted[@]}"; do
  status=0
  [ "$(cat "$build/$cfg/built" 2>/dev/null)" = "ok" ] || status=1
  [ "$status" -eq 0 ] || tail -n 20 "$build/$cfg/build.log"
  check "build of the $cfg configuration, see $build/$cfg/build.log" "$status"
done

# ============================================================================
# Test runs, one database each
# ============================================================================

# Writes "PASS ..." or "FAIL ..." into build/coverage/logs/<name>.result
run_test() {
  local name="$1" cfg="$2" seed="$3" options="$4"
  local log="$build/logs/${name}.log"
  local out="$build/logs/${name}.result"
  local dat="$build/dat/${name}.dat"
  local plusargs=("+TEST=${name%%@*}")
  local runargs=("+verilator+seed+$seed" "+verilator+coverage+file+$dat")
  local opt gen_dir gen_args status reason
  rm -f "$dat"

  if [ "$(cat "$build/$cfg/built" 2>/dev/null)" != "ok" ]; then
    echo "FAIL (build of the $cfg configuration failed)" >"$out"
    return
  fi
  for opt in $options; do
    case "$opt" in
      rand_init) runargs+=("+verilator+rand+reset+2") ;;
      +*) plusargs+=("$opt") ;;
      gen:*)
        gen_dir="$build/vectors/${name}"
        rm -rf "$gen_dir"
        gen_args="${opt#gen:}"
        read -r -a gen_args <<<"${gen_args//,/ }"
        if ! python3 dv/gen/gen_vectors.py --out "$gen_dir" --seed "$seed" "${gen_args[@]}" \
            >"$build/logs/${name}_gen.log" 2>&1; then
          echo "FAIL (vector generator failed)" >"$out"
          return
        fi
        plusargs+=("+GEN_DIR=$gen_dir")
        ;;
    esac
  done

  timeout 1800 "$build/$cfg/obj/Vtb" "${runargs[@]}" "${plusargs[@]}" >"$log" 2>&1
  status=$?
  if [ "$status" -eq 0 ] && grep -q "^TEST PASSED: ${name%%@*}\$" "$log" \
      && ! grep -q "TEST FAILED" "$log"; then
    if [ -s "$dat" ]; then
      echo "PASS ($cfg, seed $seed)" >"$out"
    else
      echo "FAIL ($cfg, seed $seed) no coverage database written" >"$out"
    fi
  else
    reason=$(grep -m1 -E "ERROR|TEST FAILED|%Error|Assertion" "$log" | cut -c1-150)
    [ "$status" -eq 124 ] && reason="wall-clock time-out"
    echo "FAIL ($cfg, seed $seed, exit $status) ${reason:-no result line}" >"$out"
  fi
}

# Longest tests of the previous run first, so the slowest one does not
# start last
order=()
while read -r _ name; do
  order+=("$name")
done < <(for name in "${names[@]}"; do
  seconds=$(grep -ho 'walltime [0-9.]*' "$build/logs/${name}.log" 2>/dev/null | tail -n 1 | cut -d' ' -f2)
  echo "${seconds:-0} $name"
done | sort -rn -k1,1)

for name in "${names[@]}"; do
  rm -f "$build/logs/${name}.result"
done
for name in "${order[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs_max" ]; do
    wait -n
  done
  run_test "$name" "${cfg_of[$name]}" "${seed_of[$name]}" "${options_of[$name]}" &
done
wait

databases=()
for name in "${names[@]}"; do
  line=$(cat "$build/logs/${name}.result" 2>/dev/null)
  [ -n "$line" ] || line="FAIL (no result written)"
  status="${line%% *}"
  note=""
  [ -n "${known_of[$name]:-}" ] && note=" (known failure list)"
  printf '%-4s %-22s %s%s\n' "$status" "$name" "${line#* }" "$note"
  if [ "$status" = "PASS" ]; then
    databases+=("$build/dat/${name}.dat")
    check "test $name" 0
  else
    check "test $name" 1
  fi
done

# ============================================================================
# Merge and report
# ============================================================================

# Only passing tests count towards the figures
merged="$build/merged.dat"
rm -f "$merged"
if [ "${#databases[@]}" -eq 0 ]; then
  check "merge, no database of a passing test" 1
  finish
fi
verilator_coverage --write "$merged" "${databases[@]}" >"$build/merge.log" 2>&1
status=$?
[ -s "$merged" ] || status=1
[ "$status" -eq 0 ] || cat "$build/merge.log"
check "merge of ${#databases[@]} databases" "$status"
[ "$status" -eq 0 ] || finish

# Annotated sources for reading the gaps
verilator_coverage --annotate "$build/annotated" --annotate-all "$merged" >"$build/annotate.log" 2>&1

# The report sums the per-test databases itself, see report.py
python3 dv/coverage/report.py --data "${databases[@]}" --exclusions "$exclusions" \
  --target 90 --summary "$build/summary.txt" --misses "$build/misses.txt" --root "$build/src"
status=$?
report_line=$(grep -E '^report: [0-9]+ passed, [0-9]+ failed' "$build/summary.txt" 2>/dev/null)
if [ -z "$report_line" ]; then
  check "coverage report, no result line" 1
else
  report_pass=$(echo "$report_line" | grep -oE '[0-9]+ passed' | grep -oE '[0-9]+')
  report_fail=$(echo "$report_line" | grep -oE '[0-9]+ failed' | grep -oE '[0-9]+')
  [ "$status" -ne 0 ] && [ "$report_fail" -eq 0 ] && report_fail=1
  passed=$((passed + report_pass))
  failed=$((failed + report_fail))
fi

finish
