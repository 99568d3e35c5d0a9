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

# Takes N slots (default 1, at most the slot count), waiting until they are
# free. A job of several slots keeps each slot it gets while it waits for
# the rest, so such jobs queue one at a time on the lock file "multi", or two
# of them could each hold a slot that the other waits for.
take_slots() {
  local wanted="${1:-1}" count index fd multi_fd=""
  slot_fds=()
  [ -n "${CI_SLOTS:-}" ] || return 0
  count=$(cat "$CI_SLOTS/count" 2>/dev/null || echo 1)
  [ "$wanted" -le "$count" ] || wanted="$count"
  if [ "$wanted" -gt 1 ]; then
    exec {multi_fd}>>"$CI_SLOTS/multi"
    flock "$multi_fd"
  fi
  while [ "${#slot_fds[@]}" -lt "$wanted" ]; do
    for ((index = 1; index <= count && ${#slot_fds[@]} < wanted; index++)); do
      exec {fd}>>"$CI_SLOTS/slot_$index"
      if flock -n "$fd"; then
        slot_fds+=("$fd")
      else
        exec {fd}>&-
      fi
    done
    [ "${#slot_fds[@]}" -ge "$wanted" ] || sleep 1
  done
  [ -z "$multi_fd" ] || exec {multi_fd}>&-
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
