#!/usr/bin/env bash
# ============================================================================
# run.sh : Runs every formal proof and prints one line per proof
# ============================================================================
#
# Usage: dv/formal/run.sh [PROOF...]
#   Without names every proof of the list runs. The proofs start longest
#   first and run in parallel on at most FORMAL_JOBS processors (default 4),
#   where a k-induction counts as two because its base case and induction
#   step run at once. Each proof and each model build runs under a
#   wall-clock limit of LIMIT seconds (default 3000). A proof that fails,
#   errors, times out or ends undecided is counted as failed, and so is a
#   proof whose model did not build.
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
  "sched_spacing   sit_fv_sched.sby    spacing_prove   full     2"
  "sched_lanefree  sit_fv_sched.sby    lanefree_prove  full     2"
  "reorder         sit_fv_reorder.sby  bmc             bounded  1"
  "sched_progress  sit_fv_sched.sby    progress_bmc    bounded  1"
  "ingress_admit   sit_fv_ingress.sby  admit_prove     full     2"
  "ingress_flip    sit_fv_ingress.sby  flip_prove      full     2"
  "sched_dl_cover  sit_fv_sched.sby    deadline_cover  cover    1"
  "sched_order     sit_fv_sched.sby    order_bmc       bounded  1"
  "sched_ersq_cov  sit_fv_sched.sby    ersq_cover      cover    1"
  "sched_ersq      sit_fv_sched.sby    ersq_bmc        bounded  1"
  "ingress_cover   sit_fv_ingress.sby  admit_cover     cover    1"
  "sched_cover     sit_fv_sched.sby    order_cover     cover    1"
  "spacing_cover   sit_fv_sched.sby    spacing_cover   cover    1"
  "ingress_kb_cov  sit_fv_ingress.sby  order_cover     cover    1"
  "lanes_4         sit_fv_lanes.sby    prove_4         full     1"
  "lanes_3         sit_fv_lanes.sby    prove_3         full     1"
  "lanes_2         sit_fv_lanes.sby    prove_2         full     1"
  "lanes_1         sit_fv_lanes.sby    prove_1         full     1"
  "lanes_cover     sit_fv_lanes.sby    cover_3         cover    1"
  "reorder_cover   sit_fv_reorder.sby  cover           cover    1"
  "flip_cover      sit_fv_ingress.sby  flip_cover      cover    1"
  "fifo_head       sit_fv_fifo.sby     prove           full     1"
  "fifo_head_odd   sit_fv_fifo.sby     odd_prove       full     1"
  "fifo_cover      sit_fv_fifo.sby     cover           cover    1"
)

only=("$@")
selected=()
declare -A named
for entry in "${proofs[@]}"; do
  read -r name _ <<<"$entry"
  if [ "${#only[@]}" -gt 0 ]; then
    match=0
    for o in "${only[@]}"; do [ "$o" = "$name" ] && match=1; done
    [ "$match" -eq 1 ] || continue
  fi
  named[$name]=1
  selected+=("$entry")
done

# A name that is not in the list counts as a failed proof
unknown=()
for o in "${only[@]}"; do
  [ -n "${named[$o]:-}" ] || unknown+=("$o")
done

if ! command -v sby >/dev/null 2>&1; then
  echo "sby is not installed, every proof counted as failed"
  echo "0 passed, $((${#selected[@]} + ${#unknown[@]})) failed"
  exit 1
fi

# ============================================================================
# Processor slots shared with the other suites of a CI run
# ============================================================================

# Under CI_SLOTS a proof asks for one slot per processor it uses, see
# dv/ci_slots.sh
source dv/ci_slots.sh

# ============================================================================
# Shared models
# ============================================================================

# Tasks of one sby file whose script and files are the same elaborate the
# same design. Each such model is built once per run from the lines of the
# sby file, and its proofs read it back as RTLIL, so only the steps that
# depend on the mode are repeated per proof.
models="$build/models"
rm -rf "$models"
mkdir -p "$models"

# Lines of one section of a preprocessed sby configuration, less comments
section_lines() {
  awk -v want="[$1]" '
    /^\[/ { inside = ($0 == want); next }
    inside && !/^[ \t]*(#|$)/ { print }'
}

# Configuration of one proof, reading the model in place of the script
proof_config() {
  awk -v model="$1" '
    /^\[/ {
      section = $0
      print
      if (section == "[script]") print "read_rtlil design.il\n"
      if (section == "[files]") print model "\n"
      next
    }
    section == "[script]" || section == "[files]" { next }
    { print }'
}

declare -A model_of model_key reason_of
model_names=()

for entry in "${selected[@]}"; do
  read -r name file task _ <<<"$entry"
  rm -f "$build/$name.rc" "$build/$name.time" "$build/$name.sby"
  if ! (cd dv/formal && sby --dumpcfg "$file" "$task") >"$build/$name.cfg" 2>&1; then
    reason_of[$name]="task $task of $file not read, see $name.cfg"
    continue
  fi

  key=$({ echo "$file"
          section_lines script <"$build/$name.cfg"
          section_lines files <"$build/$name.cfg"; } | sha1sum)
  key="${key%% *}"
  if [ -z "${model_key[$key]:-}" ]; then
    model_key[$key]="$name"
    model_names+=("$name")
    section_lines script <"$build/$name.cfg" >"$models/$name.ys"
    echo "write_rtlil ../design.il" >>"$models/$name.ys"
    echo "$file $task" >"$models/$name.task"
  fi
  model_of[$name]="${model_key[$key]}"
  proof_config "$models/${model_of[$name]}/design.il" <"$build/$name.cfg" >"$build/$name.sby"
done

# Sets up the sources as sby does for the first task of the model, then
# runs the model's own script on them
build_model() {
  local model="$1" file task
  local dir="$models/$model"
  local start
  read -r file task <"$models/$model.task"
  start=$(date +%s)
  {
    (cd dv/formal && sby --setup -f -d "$dir" "$file" "$task") &&
      mv "$models/$model.ys" "$dir/design.ys" &&
      (cd "$dir/src" && timeout "$limit" yosys -ql ../design.log ../design.ys)
  } >"$models/$model.log" 2>&1
  local rc=$?
  echo $(($(date +%s) - start)) >"$models/$model.time"

  # The queue reads the exit code as soon as the file appears, so it is
  # moved into place whole
  echo "$rc" >"$models/$model.rc.part"
  mv "$models/$model.rc.part" "$models/$model.rc"
}

# ============================================================================
# Run
# ============================================================================

run_proof() {
  local name="$1"
  local dir="$build/$name"
  local start end
  start=$(date +%s)
  timeout "$limit" sby -f -d "$dir" "$build/$name.sby" >"$build/$name.log" 2>&1
  echo $? >"$build/$name.rc"
  end=$(date +%s)
  echo $((end - start)) >"$build/$name.time"
}

declare -A cores_of cores_wanted

# Processors taken by the jobs still running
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

# Every model build is queued just ahead of the first proof that reads it.
# A proof waits in the queue until its model is built, and the first job of
# the queue that can start does, so the long proofs keep their lead.
queue=()
declare -A queued
for entry in "${selected[@]}"; do
  read -r name _ _ _ cores <<<"$entry"
  [ "$cores" -le "$jobs_max" ] || cores="$jobs_max"
  cores_wanted[$name]="$cores"
  [ -z "${reason_of[$name]:-}" ] || continue
  model="${model_of[$name]}"
  if [ -z "${queued[$model]:-}" ]; then
    queued[$model]=1
    queue+=("model $model")
  fi
  queue+=("proof $name")
done

run_start=$(date +%s)
while [ "${#queue[@]}" -gt 0 ]; do
  pick=-1
  for index in "${!queue[@]}"; do
    read -r what item <<<"${queue[$index]}"
    if [ "$what" = "proof" ]; then
      model="${model_of[$item]}"
      [ -f "$models/$model.rc" ] || continue
      if [ "$(cat "$models/$model.rc")" != "0" ]; then
        reason_of[$item]="model $model did not build, see models/$model.log"
        unset "queue[$index]"
        continue
      fi
    fi
    pick="$index"
    break
  done

  cores=1
  if [ "$pick" -ge 0 ]; then
    read -r what item <<<"${queue[$pick]}"
    [ "$what" = "model" ] || cores="${cores_wanted[$item]}"
  fi
  if [ "$pick" -lt 0 ] || [ $(($(cores_used) + cores)) -gt "$jobs_max" ]; then
    [ "${#queue[@]}" -gt 0 ] || break
    wait -n
    [ $? -ne 127 ] || sleep 1
    continue
  fi

  unset "queue[$pick]"
  take_slots "$cores"
  if [ "$what" = "model" ]; then
    build_model "$item" &
  else
    run_proof "$item" &
  fi
  cores_of[$!]="$cores"
  drop_slots
done
wait
run_seconds=$(($(date +%s) - run_start))

# ============================================================================
# Report
# ============================================================================

for model in "${model_names[@]}"; do
  users=()
  for name in "${!model_of[@]}"; do
    [ "${model_of[$name]}" != "$model" ] || users+=("$name")
  done
  rc=$(cat "$models/$model.rc" 2>/dev/null || echo missing)
  seconds=$(cat "$models/$model.time" 2>/dev/null || echo "?")
  user=$(grep -oE "user: [0-9.]+s" "$models/$model/design.log" 2>/dev/null | tail -n 1 | grep -oE "[0-9.]+")
  case "$rc" in
    0) state="built" ;;
    124) state="NOT BUILT (time-out after ${limit} s)" ;;
    *) state="NOT BUILT (exit $rc)" ;;
  esac
  printf 'model %-16s %-30s %s s, user %s s  %s\n' "$model" \
    "$(printf '%s\n' "${users[@]}" | sort | tr '\n' ' ')" "$seconds" "${user:-?}" "$state"
done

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
  if [ -n "${reason_of[$name]:-}" ]; then
    verdict="FAIL (${reason_of[$name]})"
  elif [ "$rc" = "124" ]; then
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

for name in "${unknown[@]}"; do
  printf '%-16s %-36s %s s  %s\n' "$name" "-" "?" "FAIL (no such proof)"
  failed=$((failed + 1))
done

echo "${passed} passed, ${failed} failed, ${run_seconds} s on at most ${jobs_max} processors"
[ "$failed" -eq 0 ]
