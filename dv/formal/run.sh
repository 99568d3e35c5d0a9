#!/usr/bin/env bash
# ============================================================================
# run.sh : Runs every formal proof and prints one line per proof
# ============================================================================
#
# Usage: dv/formal/run.sh [PROOF...]
#   Without names every proof of the list runs. The proofs start longest
#   first and run in parallel on at most FORMAL_JOBS processors (default 4),
#   where a k-induction counts as two because its base case and induction
#   step run at once. Each proof runs under a wall-clock limit of LIMIT
#   seconds (default 3000). A proof that fails, errors, times out or ends
#   undecided is counted as failed.
set -u
cd "$(dirname "$0")/../.."

build="${FORMAL_BUILD:-build/formal}"
case "$build" in
  /*) ;;
  *) build="$PWD/$build" ;;
esac
limit="${LIMIT:-3000}"
jobs_max="${FORMAL_JOBS:-4}"
mkdir -p "$build"

# ============================================================================
# Proof list, longest first: name, sby file, task, kind, cores
# ============================================================================

proofs=(
  "tse_cover       sit_fv_tse.sby      cover           cover    1"
  "tse_leaf        sit_fv_tse.sby      leaf_prove      full     1"
  "tse             sit_fv_tse.sby      prove           full     1"
  "sched_rate      sit_fv_sched.sby    rate_prove      full     1"
  "reorder_drop    sit_fv_reorder.sby  drop            bounded  1"
  "sched_rate_cov  sit_fv_sched.sby    rate_cover      cover    1"
  "sched_rate_bmc  sit_fv_sched.sby    rate_bmc        bounded  1"
  "sched_pool_cov  sit_fv_sched.sby    pool_cover      cover    1"
  "sched_pool      sit_fv_sched.sby    pool_bmc        bounded  1"
  "drop_cover      sit_fv_reorder.sby  drop_cover      cover    1"
  "sched_deadline  sit_fv_sched.sby    deadline_prove  full     2"
  "reorder         sit_fv_reorder.sby  bmc             bounded  1"
  "sched_progress  sit_fv_sched.sby    progress_bmc    bounded  1"
  "ingress_admit   sit_fv_ingress.sby  admit_prove     full     2"
  "ingress_flip    sit_fv_ingress.sby  flip_prove      full     2"
  "sched_dl_cover  sit_fv_sched.sby    deadline_cover  cover    1"
  "sched_order     sit_fv_sched.sby    order_bmc       bounded  1"
  "ingress_cover   sit_fv_ingress.sby  admit_cover     cover    1"
  "sched_cover     sit_fv_sched.sby    order_cover     cover    1"
  "reorder_cover   sit_fv_reorder.sby  cover           cover    1"
  "flip_cover      sit_fv_ingress.sby  flip_cover      cover    1"
  "fifo_head       sit_fv_fifo.sby     prove           full     1"
  "fifo_head_odd   sit_fv_fifo.sby     odd_prove       full     1"
  "fifo_cover      sit_fv_fifo.sby     cover           cover    1"
)

only=("$@")
selected=()
for entry in "${proofs[@]}"; do
  read -r name _ <<<"$entry"
  if [ "${#only[@]}" -gt 0 ]; then
    match=0
    for o in "${only[@]}"; do [ "$o" = "$name" ] && match=1; done
    [ "$match" -eq 1 ] || continue
  fi
  selected+=("$entry")
done

if ! command -v sby >/dev/null 2>&1; then
  echo "sby is not installed, every proof counted as failed"
  echo "0 passed, ${#selected[@]} failed"
  exit 1
fi

# ============================================================================
# Processor slots shared with the other suites of a CI run
# ============================================================================

# Under CI_SLOTS a proof holds one slot per processor it uses, see
# dv/ci_slots.sh
source dv/ci_slots.sh

# ============================================================================
# Run
# ============================================================================

run_proof() {
  local name="$1" file="$2" task="$3"
  local dir="$build/$name"
  local start end
  start=$(date +%s)
  (cd dv/formal && timeout "$limit" sby -f -d "$dir" "$file" "$task") >"$build/$name.log" 2>&1
  echo $? >"$build/$name.rc"
  end=$(date +%s)
  echo $((end - start)) >"$build/$name.time"
}

declare -A cores_of

# Processors taken by the proofs still running
cores_used() {
  local total=0 pid
  for pid in "${!cores_of[@]}"; do
    if kill -0 "$pid" 2>/dev/null; then
      total=$((total + cores_of[$pid]))
    else
      unset "cores_of[$pid]"
    fi
  done
  echo "$total"
}

run_start=$(date +%s)
for entry in "${selected[@]}"; do
  read -r name file task _ cores <<<"$entry"
  [ "$cores" -le "$jobs_max" ] || cores="$jobs_max"
  while [ $(($(cores_used) + cores)) -gt "$jobs_max" ]; do
    wait -n
  done
  rm -f "$build/$name.rc" "$build/$name.time"
  take_slots "$cores"
  run_proof "$name" "$file" "$task" &
  cores_of[$!]="$cores"
  drop_slots
done
wait
run_seconds=$(($(date +%s) - run_start))

# ============================================================================
# Report
# ============================================================================

passed=0
failed=0
for entry in "${selected[@]}"; do
  read -r name file task kind _ <<<"$entry"
  rc=$(cat "$build/$name.rc" 2>/dev/null || echo missing)
  seconds=$(cat "$build/$name.time" 2>/dev/null || echo "?")
  status=$(cat "$build/$name/status" 2>/dev/null | head -n 1)
  depth=$(grep -E "^depth" "$build/$name/config.sby" 2>/dev/null | grep -oE "[0-9]+" | tail -n 1)
  case "$kind" in
    full) what="full proof" ;;
    bounded) what="bounded, depth ${depth:-?}" ;;
    cover) what="covers, depth ${depth:-?}" ;;
  esac
  if [ "$rc" = "124" ]; then
    verdict="FAIL (time-out after ${limit} s, undecided)"
  elif [ "$rc" = "0" ] && [ "${status%% *}" = "PASS" ]; then
    verdict="PASS"
  else
    verdict="FAIL (${status:-no status}, exit $rc)"
  fi
  printf '%-16s %-36s %s s  %s\n' "$name" "$what" "$seconds" "$verdict"
  if [ "$verdict" = "PASS" ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done

echo "${passed} passed, ${failed} failed, ${run_seconds} s on at most ${jobs_max} processors"
[ "$failed" -eq 0 ]
