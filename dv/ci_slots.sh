# ============================================================================
# ci_slots.sh : Processor slots shared by the suites of a CI run
# ============================================================================
#
# Sourced by the runners. With CI_SLOTS naming a folder, a job holds one lock
# file of it per processor it uses (the file count gives how many) for as
# long as it runs, so that suites started side by side never run more jobs
# than there are processors and no job reaches its wall-clock limit through
# crowding. The parent takes the lock and the job inherits it as an open
# descriptor. Without CI_SLOTS both functions do nothing.

slot_fds=()

# Ticket of a waiting job, a name in CI_SLOTS/queue that sorts by arrival
queue_ticket() {
  local number
  mkdir -p "$CI_SLOTS/queue"
  exec {number}>>"$CI_SLOTS/queue.lock"
  flock "$number"
  local next
  next=$(($(cat "$CI_SLOTS/queue.next" 2>/dev/null || echo 0) + 1))
  echo "$next" >"$CI_SLOTS/queue.next"
  exec {number}>&-
  printf '%09d' "$next"
}

# First live ticket of the queue. A ticket whose job has gone is removed.
queue_head() {
  local ticket
  for ticket in $(ls "$CI_SLOTS/queue" 2>/dev/null); do
    if kill -0 "${ticket#*_}" 2>/dev/null; then
      echo "$ticket"
      return
    fi
    rm -f "$CI_SLOTS/queue/$ticket"
  done
}

# Takes up to N slots (default 1), waiting until one is free. Jobs are
# served in the order they asked, so a suite whose job has just ended cannot
# take the slot again ahead of a suite that has waited. A job that asks for
# several slots waits for its first only and takes of the rest those free at
# that moment. Waiting for the rest would leave a processor idle behind it,
# with every later job, for as long as the longest job ahead runs, while a
# job that runs short of its slots only shares a processor.
take_slots() {
  local wanted="${1:-1}" count index fd ticket
  slot_fds=()
  [ -n "${CI_SLOTS:-}" ] || return 0
  count=$(cat "$CI_SLOTS/count" 2>/dev/null || echo 1)
  [ "$wanted" -le "$count" ] || wanted="$count"
  ticket="$(queue_ticket)_$BASHPID"
  : >"$CI_SLOTS/queue/$ticket"
  while [ "${#slot_fds[@]}" -eq 0 ]; do
    if [ "$(queue_head)" = "$ticket" ]; then
      for ((index = 1; index <= count && ${#slot_fds[@]} < wanted; index++)); do
        exec {fd}>>"$CI_SLOTS/slot_$index"
        if flock -n "$fd"; then
          slot_fds+=("$fd")
        else
          exec {fd}>&-
        fi
      done
    fi
    [ "${#slot_fds[@]}" -gt 0 ] || sleep 1
  done
  rm -f "$CI_SLOTS/queue/$ticket"
}

# Closes the parent's copies of the slot descriptors
drop_slots() {
  local fd
  for fd in "${slot_fds[@]}"; do
    exec {fd}>&-
  done
  slot_fds=()
}

# Run as a script, "bash dv/ci_slots.sh N COMMAND...", it takes N slots and
# runs COMMAND holding them
if [ "${BASH_SOURCE[0]}" = "$0" ]; then
  wanted="${1:?usage: ci_slots.sh SLOTS COMMAND...}"
  shift
  take_slots "$wanted"
  exec "$@"
fi
