#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : Builds the top-level bench and runs the listed tests
# ============================================================================
#
# Usage: dv/run_tests.sh [--coverage] SIMULATOR [TEST...]
#   SIMULATOR is verilator, or the name of a simulator whose command the make
#   include defines as <NAME>_SIM (upper case). With TEST names, only those
#   tests of the list run, and a name that is in no list fails. JOBS sets
#   how many tests run at once (default: the number of processors),
#   BUILD_JOBS the build threads (default 0, every processor), and TB_BUILD
#   the build folder (default build/tb/SIMULATOR). REUSE_BUILD=1 runs on the
#   builds of the previous run where they exist. Where the make include
#   defines <NAME>_DPI_LIB, the option that loads a shared library for the
#   DPI, the reference model is built once as a library for every test
#   rather than compiled by each. The longest tests start first, by the wall
#   times of the previous run in the build folder or else by
#   dv/tests/tests.seconds.
#
#   MODEL_BUILD names a folder where the reference model library was
#   already built (by make -C dv/model, with a file "built" holding ok), so
#   that runs on copies of the RTL share one build.
#
#   --coverage builds with line and user coverage (verilator only), also
#   runs the coverage known-failure list, writes one database per test into
#   TB_BUILD/dat (default build/coverage) and counts a test as passed only
#   when its database was written. dv/coverage/run.sh merges and reports.
set -u
cd "$(dirname "$0")/.."

coverage=0
if [ "${1:-}" = "--coverage" ]; then
  coverage=1
  shift
fi
sim="${1:-verilator}"
shift || true
only=("$@")
lists=("dv/tests/tests.list")
known_list="dv/coverage/known_failures.list"
if [ "$coverage" -eq 1 ]; then
  lists+=("$known_list")
  build="${TB_BUILD:-build/coverage}"
else
  build="${TB_BUILD:-build/tb/${sim}}"
fi
mkdir -p "$build"

# One run at a time per build folder, so that builds and logs are not shared
exec 9>"$build/.lock"
if ! flock -n 9; then
  echo "waiting for another run in $build"
  flock 9
fi

# ============================================================================
# Processor slots shared with the other suites of a CI run
# ============================================================================

# Under CI_SLOTS every test holds one slot, see dv/ci_slots.sh
source dv/ci_slots.sh

# ============================================================================
# Commands from the make variables
# ============================================================================

make_var() {
  local probe="$build/print_var.mk"
  printf 'print-var:\n\t@echo $(%s)\n' "$1" >"$probe"
  make -s --no-print-directory -f Makefile -f "$probe" print-var 2>/dev/null
}

rand_init=""
rand_var=""
dpi_opt=""
if [ "$sim" = "verilator" ]; then
  sim_cmd="${VERILATOR:-$(make_var VERILATOR)}"
else
  prefix="$(echo "$sim" | tr '[:lower:]' '[:upper:]')"
  var="${prefix}_SIM"
  sim_cmd="${!var:-$(make_var "$var")}"
  rand_var="${prefix}_RAND_INIT"
  rand_init="${!rand_var:-$(make_var "$rand_var")}"
  dpi_var="${prefix}_DPI_LIB"
  dpi_opt="${!dpi_var-$(make_var "$dpi_var")}"
fi

# ============================================================================
# Sources
# ============================================================================

rtl_list="${RTL_F:-rtl/sit.f}"
macros=(dv/macros/*.sv)
[ -e "${macros[0]}" ] || macros=()
model=()
for f in dv/model/*.cc; do
  case "$f" in
    *selftest* | *_passes.cc) ;;
    *) model+=("$f") ;;
  esac
done

missing=""
[ -n "$sim_cmd" ] || missing="no command for simulator $sim in the make variables"
[ "$coverage" -eq 0 ] || [ "$sim" = "verilator" ] \
  || missing="${missing:+$missing; }coverage needs the verilator build"
[ -f "$rtl_list" ] || missing="${missing:+$missing; }$rtl_list is missing"
[ -f dv/model/sit_model.h ] || missing="${missing:+$missing; }reference model is missing"
for list in "${lists[@]}"; do
  [ -f "$list" ] || missing="${missing:+$missing; }test list $list is missing"
done

# ============================================================================
# Verilator builds, one per configuration
# ============================================================================

build_verilator() {
  local cfg="$1"
  local dir="$build/$cfg"
  local defines=() instrument=() optimize=(-CFLAGS -O2)
  [ "$cfg" = "small" ] && defines=(-DSIT_CFG_SMALL)
  # Functions are split small because the settle function of the
  # instrumented bench takes over half an hour to compile in one piece. Its
  # constructors and coverage set-up (about 70 MB of C++ in the full
  # configuration) run once, so they are compiled without optimization.
  # The C++ files are joined into a fixed number of groups, because by
  # default Verilator makes one group per build job, so that on two
  # processors the reduced configuration compiled as two pieces of 37 MB.
  # The rest takes -O1, which built the reduced configuration in a fifth
  # less processor time than -O2 and ran its short tests as fast.
  if [ "$coverage" -eq 1 ]; then
    instrument=(--coverage-line --coverage-user --output-split-cfuncs 300 --output-groups 8)
    optimize=(-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1")
  fi
  mkdir -p "$dir"
  rm -f "$dir/built"
  if [ "${REUSE_BUILD:-0}" = "1" ] && [ -x "$dir/obj/Vtb" ]; then
    echo "reusing the build in $dir/obj" >"$dir/build.log"
    echo ok >"$dir/built"
    return
  fi
  if [ "$(cat "$model_dir/built" 2>/dev/null)" != "ok" ]; then
    echo "model library build failed, see $model_dir/build.log" >"$dir/build.log"
    echo failed >"$dir/built"
    return
  fi
  if $sim_cmd --binary --timing --assert -j "${BUILD_JOBS:-0}" --timescale 1ns/1ps \
      "${instrument[@]}" -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
      "${defines[@]}" --top-module tb -Mdir "$dir/obj" \
      "${optimize[@]}" -CFLAGS "-I$PWD/dv/model" \
      -f "$rtl_list" "${macros[@]}" -f dv/tb/tb.f "${model_lib}.a" \
      >"$dir/build.log" 2>&1; then
    echo ok >"$dir/built"
  else
    echo failed >"$dir/built"
  fi
}

# ============================================================================
# Simulator runs
# ============================================================================

# The model takes about 17 s of processor time to compile, twice the whole
# run of a short test, so it is built once as a library for every build and
# test of the run, together with the model-only runner of the replay tests.
model_dir="${MODEL_BUILD:-$build/model}"
case "$model_dir" in
  /*) ;;
  *) model_dir="$PWD/$model_dir" ;;
esac
model_lib="$model_dir/libsit_model"
runner_bin="$model_dir/sit_model_graceful"
build_model() {
  if [ -n "${MODEL_BUILD:-}" ]; then
    [ -f "$model_dir/built" ] || echo "no model build in $model_dir" >"$model_dir/built"
    return
  fi
  rm -f "$model_dir/built"
  mkdir -p "$model_dir"
  local threads="${BUILD_JOBS:-0}"
  [ "$threads" -gt 0 ] || threads=$(nproc)
  if make -C dv/model -j "$threads" BUILD="$model_dir" "${model_lib}.so" "${model_lib}.a" \
      "$runner_bin" >"$model_dir/build.log" 2>&1; then
    echo ok >"$model_dir/built"
  else
    echo failed >"$model_dir/built"
  fi
}

# Sets sim_args to the sources and compile options of one test
sim_options() {
  local cfg="$1" rand="$2"
  local extra=()
  sim_args=()
  [ "$cfg" = "small" ] && sim_args+=(-DSIT_CFG_SMALL)
  if [ "$rand" -eq 1 ]; then
    read -r -a extra <<<"$rand_init"
    sim_args+=("${extra[@]}")
  fi
  sim_args+=(-f "$rtl_list" "${macros[@]}" -f dv/tb/tb.f --top tb)
  if [ -n "$dpi_opt" ]; then
    sim_args+=("$dpi_opt" "$model_lib")
  else
    sim_args+=("${model[@]}")
  fi
}

# ============================================================================
# One test
# ============================================================================

# Writes "PASS|FAIL detail" into <build>/<name>.result
run_test() {
  local name="$1" cfg="$2" seed="$3" options="$4"
  local log="$build/${name}.log"
  local out="$build/${name}.result"
  local dat="$build/dat/${name}.dat"
  local plusargs=("+TEST=${name%%@*}")
  local rand=0 status opt gen_dir gen_args reason
  local runargs=() sim_args=()

  for opt in $options; do
    case "$opt" in
      rand_init) rand=1 ;;
      +*) plusargs+=("$opt") ;;
      gen:*)
        # Generator arguments, comma separated, into a folder of this test
        gen_dir="$build/${name}_vectors"
        rm -rf "$gen_dir"
        gen_args="${opt#gen:}"
        read -r -a gen_args <<<"${gen_args//,/ }"
        if ! python3 dv/gen/gen_vectors.py --out "$gen_dir" --seed "$seed" "${gen_args[@]}" \
            >"$build/${name}_gen.log" 2>&1; then
          echo "FAIL (vector generator failed, see $build/${name}_gen.log)" >"$out"
          return
        fi
        plusargs+=("+GEN_DIR=$gen_dir")
        ;;
      replay:*)
        # Trace of the model-only graceful runner, same seed, for the block
        gen_dir="$build/${name}_replay.txt"
        gen_args="${opt#replay:}"
        read -r -a gen_args <<<"${gen_args//,/ }"
        if [ "$(cat "$model_dir/built" 2>/dev/null)" != "ok" ]; then
          echo "FAIL (model build failed, see $model_dir/build.log)" >"$out"
          return
        fi
        if ! "$runner_bin" --seed "$seed" "${gen_args[@]}" --trace "$gen_dir" \
            >"$build/${name}_runner.log" 2>&1; then
          echo "FAIL (model-only runner failed, see $build/${name}_runner.log)" >"$out"
          return
        fi
        plusargs+=("+REPLAY_FILE=$gen_dir")
        ;;
    esac
  done

  if [ "$sim" = "verilator" ]; then
    if [ "$(cat "$build/$cfg/built" 2>/dev/null)" != "ok" ]; then
      echo "FAIL (build of the $cfg configuration failed, see $build/$cfg/build.log)" >"$out"
      return
    fi
    runargs=("+verilator+seed+$seed")
    [ "$rand" -eq 1 ] && runargs+=("+verilator+rand+reset+2")
    if [ "$coverage" -eq 1 ]; then
      mkdir -p "$build/dat"
      rm -f "$dat"
      runargs+=("+verilator+coverage+file+$dat")
    fi
    timeout 3600 "$build/$cfg/obj/Vtb" "${runargs[@]}" "${plusargs[@]}" >"$log" 2>&1
    status=$?
  else
    if [ "$rand" -eq 1 ] && [ -z "$rand_init" ]; then
      echo "FAIL (no random initial state option ${rand_var} in the make variables)" >"$out"
      return
    fi
    if [ -n "$dpi_opt" ] && [ "$(cat "$model_dir/built" 2>/dev/null)" != "ok" ]; then
      echo "FAIL (model library build failed, see $model_dir/build.log)" >"$out"
      return
    fi
    sim_options "$cfg" "$rand"
    timeout 3600 $sim_cmd "${sim_args[@]}" --seed "$seed" "${plusargs[@]}" >"$log" 2>&1
    status=$?
  fi

  if [ "$status" -eq 0 ] && grep -q "^TEST PASSED: ${name%%@*}\$" "$log" \
      && ! grep -q "TEST FAILED" "$log"; then
    if [ "$coverage" -eq 1 ] && [ ! -s "$dat" ]; then
      echo "FAIL ($cfg, seed $seed) no coverage database written" >"$out"
    else
      echo "PASS ($cfg, seed $seed)" >"$out"
    fi
  else
    reason=$(grep -m1 -E "ERROR|TEST FAILED|%Error|Assertion" "$log" | cut -c1-150)
    [ "$status" -eq 124 ] && reason="wall-clock time-out"
    echo "FAIL ($cfg, seed $seed, exit $status) ${reason:-no result line}" >"$out"
  fi
}

# ============================================================================
# Test list
# ============================================================================

# Tests of the known-failure list are kept out of the top-level list until
# they pass. The coverage run includes them, and they count as failures
# while they fail.
names=()
declare -A cfg_of seed_of options_of known_of
for list in "${lists[@]}"; do
  [ -f "$list" ] || continue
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
    [ "$list" = "$known_list" ] && known_of[$name]=1
  done <"$list"
done

# A requested name in no list fails rather than selecting nothing
unknown=()
for o in "${only[@]}"; do
  [ -n "${cfg_of[$o]+set}" ] || unknown+=("$o")
done
if [ "${#only[@]}" -eq 0 ] && [ "${#names[@]}" -eq 0 ] && [ -z "$missing" ]; then
  missing="no test selected from ${lists[*]}"
fi

for name in "${names[@]}"; do
  rm -f "$build/${name}.result"
done

# ============================================================================
# Builds and runs
# ============================================================================

jobs_max="${JOBS:-$(nproc)}"

# Longest tests first, so that the slowest one does not start last. A test
# of unknown time starts among the first.
declare -A known_seconds
if [ -f dv/tests/tests.seconds ]; then
  while read -r name seconds; do
    case "$name" in
      '' | \#*) continue ;;
    esac
    known_seconds[$name]="$seconds"
  done <dv/tests/tests.seconds
fi
order=()
while read -r _ name; do
  order+=("$name")
done < <(for name in "${names[@]}"; do
  seconds=$(cat "$build/${name}.seconds" 2>/dev/null)
  [ -n "$seconds" ] || seconds="${known_seconds[$name]:-100000}"
  echo "$seconds $name"
done | sort -s -rn -k1,1)
for name in "${names[@]}"; do
  rm -f "$build/${name}.seconds"
done

if [ -z "$missing" ]; then
  # The Verilator builds link the model library, so it is built first
  build_model
  if [ "$sim" = "verilator" ]; then
    # Only the configurations of this run keep a build marker
    for dir in "$build"/*/; do
      [ "$dir" -ef "$model_dir" ] || rm -f "$dir/built"
    done
    # The builds take no processor slot and the full one starts first,
    # because every long test waits for it. On two processors it would
    # otherwise queue behind the proofs and mutants that hold the slots.
    declare -A wanted
    for name in "${names[@]}"; do wanted[${cfg_of[$name]}]=1; done
    for cfg in full small; do
      [ -n "${wanted[$cfg]:-}" ] || continue
      build_verilator "$cfg" &
    done
    wait
  fi

  for name in "${order[@]}"; do
    while [ "$(jobs -rp | wc -l)" -ge "$jobs_max" ]; do
      wait -n
    done
    take_slots 1
    (
      start=$SECONDS
      run_test "$name" "${cfg_of[$name]}" "${seed_of[$name]}" "${options_of[$name]}"
      echo $((SECONDS - start)) >"$build/${name}.seconds"
    ) &
    drop_slots
  done
  wait
fi

# ============================================================================
# Results, one line per test in list order
# ============================================================================

passed=0
failed=0
known=0
rm -f "$build/passed.list"
touch "$build/passed.list"
for name in "${names[@]}"; do
  if [ -n "$missing" ]; then
    line="FAIL ($missing)"
  else
    line=$(cat "$build/${name}.result" 2>/dev/null)
    [ -n "$line" ] || line="FAIL (no result written)"
  fi
  status="${line%% *}"
  note=""
  [ -n "${known_of[$name]:-}" ] && note=" (known failure list)"
  # A target test marked known_failure runs and reports every time. Its
  # failure is counted apart only when it ran to its end and every error
  # it raised is a missed target, so that a beat unlike the model still fails.
  target_miss=0
  log="$build/${name}.log"
  if [[ " ${options_of[$name]} " == *" known_failure "* ]] && [ -z "$missing" ] \
      && grep -q "^TEST FAILED: ${name%%@*}," "$log" 2>/dev/null \
      && grep -q "ERROR cycle [0-9]*: target missed" "$log" \
      && ! grep "ERROR cycle" "$log" | grep -vq "ERROR cycle [0-9]*: target missed"; then
    target_miss=1
  fi
  if [ "$status" = "PASS" ]; then
    passed=$((passed + 1))
    echo "$name" >>"$build/passed.list"
    [[ " ${options_of[$name]} " == *" known_failure "* ]] \
      && note=" (passes, still marked known_failure)"
  elif [ "$target_miss" -eq 1 ]; then
    known=$((known + 1))
    note=" (known failure, README known issues)"
  else
    failed=$((failed + 1))
  fi
  seconds=$(cat "$build/${name}.seconds" 2>/dev/null)
  printf '%-4s %-26s %5s s  %s%s\n' "$status" "$name" "${seconds:--}" "${line#* }" "$note"
done

# Wall times of this run, the form of dv/tests/tests.seconds
{
  rule="# $(printf '=%.0s' {1..76})"
  echo "$rule"
  echo "# tests.seconds : Wall time of each top-level test"
  echo "$rule"
  echo "# Written by dv/run_tests.sh with JOBS=$jobs_max."
  echo "# The runner starts the longest tests first."
  for name in "${names[@]}"; do
    seconds=$(cat "$build/${name}.seconds" 2>/dev/null)
    [ -n "$seconds" ] && echo "$name $seconds"
  done
} >"$build/tests.seconds"
for name in "${unknown[@]}"; do
  failed=$((failed + 1))
  printf '%-4s %-22s %s\n' "FAIL" "$name" "(not in ${lists[*]})"
done
if [ "${#names[@]}" -eq 0 ] && [ "${#unknown[@]}" -eq 0 ] && [ -n "$missing" ]; then
  failed=$((failed + 1))
  echo "FAIL ($missing)"
fi

# ============================================================================
# Timing over the random tests
# ============================================================================

# Every beat of a random test with the sink always ready is shown exactly
# D + nC cycles after its symbol start; the deviation required is zero.
timing_logs=()
if [ "$coverage" -eq 0 ]; then
  for f in "$build"/random_*.log "$build"/timing.log; do
    [ -f "$f" ] && timing_logs+=("$f")
  done
fi
if [ "${#timing_logs[@]}" -gt 0 ]; then
  grep -h '^timing (make test' "${timing_logs[@]}" | awk '
    function lo(a, b) { return (a == "" || b + 0 < a + 0) ? b + 0 : a }
    function hi(a, b) { return (a == "" || b + 0 > a + 0) ? b + 0 : a }
    /beats, D deviation/ {
      for (i = 1; i <= NF; i++) {
        if ($i == "beats,") beats += $(i - 1)
        if ($i == "D") { d_lo = lo(d_lo, $(i + 2)); d_hi = hi(d_hi, $(i + 4)) }
        if ($i == "C") { c_lo = lo(c_lo, $(i + 2)); c_hi = hi(c_hi, $(i + 4)) }
      }
      logs++
    }
    END {
      if (logs == 0) print "timing over the random tests (make test): no beat measured"
      else printf "timing over the random tests (make test): %d beats in %d tests, D deviation %d to %d, cadence deviation %d to %d cycles\n", beats, logs, d_lo, d_hi, c_lo, c_hi
    }'
fi

if [ "$known" -gt 0 ]; then
  echo "${passed} passed, ${failed} failed, ${known} known failures"
else
  echo "${passed} passed, ${failed} failed"
fi
[ "$failed" -eq 0 ]
