#!/usr/bin/env bash
# Bounded proofs of the state streamer
set -u
out=${1:?usage: run.sh OUTPUT_DIR [TASK...]}
shift
mkdir -p "$out"
out=$(cd "$out" && pwd)
here=$(cd "$(dirname "$0")" && pwd)
export TMPDIR=/tmp

if ! command -v sby > /dev/null; then
  echo "FAIL: sby not found"
  exit 1
fi

# Name each task with its sby file
declare -A file_of=(
  [bounds]=streamer.sby
  [sanity_reads]=streamer.sby
  [sanity_writes]=streamer.sby
  [map]=streamer_map.sby
  [reach_hit]=streamer_map.sby
  [reach_map_stale]=streamer_map.sby
  [map_unit]=fail_map.sby
  [map_unit_prove]=fail_map.sby
  [reach_set]=fail_map.sby
  [reach_full]=fail_map.sby
)
# Leave the short-pulse tasks out unless named, because their solver needs more memory than a
# shared machine has before it reaches the first read of pulse 1. Leave the unbounded map proof
# out too, because it has not been seen to finish.
order=(bounds sanity_reads sanity_writes map_unit reach_set reach_full)
if [ $# -gt 0 ]; then
  tasks=("$@")
else
  tasks=("${order[@]}")
fi
for task in "${tasks[@]}"; do
  if [ -z "${file_of[$task]:-}" ]; then
    echo "FAIL: unknown task $task"
    exit 1
  fi
done

# Run one task in its own folder; sby exits 0 only when the result is the expected one, and the
# sanity and reach tasks expect to fail on their deliberately false assertion
run_task() {
  local task=$1
  rm -rf "${out:?}/$task" "$out/$task.rc"
  echo "== formal: start $task"
  (cd "$here" && timeout 3000 sby -f -d "$out/$task" "${file_of[$task]}" "$task") > "$out/$task.log" 2>&1
  echo $? > "$out/$task.rc"
  echo "== formal: end $task"
}

# Run two tasks at a time
for ((i = 0; i < ${#tasks[@]}; i += 2)); do
  run_task "${tasks[$i]}" &
  if [ $((i + 1)) -lt ${#tasks[@]} ]; then
    run_task "${tasks[$((i + 1))]}"
  fi
  wait
done

failures=0
for task in "${tasks[@]}"; do
  rc=$(cat "$out/$task.rc" 2>/dev/null || echo missing)
  summary=$(grep -E "DONE \(" "$out/$task.log" | tail -1 | sed 's/.*DONE/DONE/')
  if [ "$rc" = 0 ]; then
    echo "PASS $task: ${summary}, $(grep -E 'Elapsed clock time' "$out/$task.log" | tail -1 | sed 's/.*summary: //')"
  else
    echo "FAIL $task: rc $rc, ${summary:-no result}"
    failures=$((failures + 1))
  fi
done

if [ $failures -ne 0 ]; then
  echo "formal: $failures failed"
  exit 1
fi
echo "formal: all passed"
