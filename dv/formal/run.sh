#!/usr/bin/env bash
# ============================================================================
# run.sh : Runs every formal proof and prints one line per proof
# ============================================================================
#
# Usage: dv/formal/run.sh [PROOF...]
#   Without names every proof of the list runs. The proofs run in parallel,
#   each under a wall-clock limit of LIMIT seconds (default 570). A proof that
#   fails, errors, times out or ends undecided is counted as failed.
set -u
cd "$(dirname "$0")/../.."

build="${FORMAL_BUILD:-build/formal}"
case "$build" in
  /*) ;;
  *) build="$PWD/$build" ;;
esac
limit="${LIMIT:-570}"
mkdir -p "$build"

# ============================================================================
# Proof list: name, sby file, task, kind
# ============================================================================

proofs=(
  "sched_order     sit_fv_sched.sby    order_bmc     bounded"
  "sched_progress  sit_fv_sched.sby    progress_bmc  bounded"
  "sched_cover     sit_fv_sched.sby    order_cover   cover"
  "sched_pool      sit_fv_sched.sby    pool_bmc      bounded"
  "sched_pool_cov  sit_fv_sched.sby    pool_cover    cover"
  "tse             sit_fv_tse.sby      prove         full"
  "tse_cover       sit_fv_tse.sby      cover         cover"
  "reorder         sit_fv_reorder.sby  bmc           bounded"
  "reorder_cover   sit_fv_reorder.sby  cover         cover"
  "ingress_admit   sit_fv_ingress.sby  admit_prove   full"
  "ingress_flip    sit_fv_ingress.sby  flip_prove    full"
  "ingress_cover   sit_fv_ingress.sby  admit_cover   cover"
  "flip_cover      sit_fv_ingress.sby  flip_cover    cover"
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

for entry in "${selected[@]}"; do
  read -r name file task _ <<<"$entry"
  rm -f "$build/$name.rc" "$build/$name.time"
  run_proof "$name" "$file" "$task" &
done
wait

# ============================================================================
# Report
# ============================================================================

passed=0
failed=0
for entry in "${selected[@]}"; do
  read -r name file task kind <<<"$entry"
  rc=$(cat "$build/$name.rc" 2>/dev/null || echo missing)
  seconds=$(cat "$build/$name.time" 2>/dev/null || echo "?")
  status=$(cat "$build/$name/status" 2>/dev/null | head -n 1)
  depth=$(grep -E "^depth" "$build/$name/config.sby" 2>/dev/null | grep -oE '[0-9]+' | head -n 1)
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

echo "${passed} passed, ${failed} failed"
[ "$failed" -eq 0 ]
