#!/usr/bin/env bash
# Bounded proofs of the state streamer
set -u
out=${1:?usage: run.sh OUTPUT_DIR}
mkdir -p "$out"
out=$(cd "$out" && pwd)
here=$(cd "$(dirname "$0")" && pwd)
export TMPDIR=/tmp

if ! command -v sby > /dev/null; then
  echo "FAIL: sby not found"
  exit 1
fi

failures=0

# Run one task in its own folder; sby exits 0 only when the result is the expected one, and the
# sanity tasks expect to fail on their deliberately false assertion
run_task() {
  local task=$1
  rm -rf "${out:?}/$task" "$out/$task.rc"
  (cd "$here" && timeout 2400 sby -f -d "$out/$task" streamer.sby "$task") > "$out/$task.log" 2>&1
  echo $? > "$out/$task.rc"
}

# Run the long proof beside the two sanity tasks, two jobs at a time
echo "== formal: bounds, sanity_reads, sanity_writes"
run_task bounds &
run_task sanity_reads
run_task sanity_writes
wait

for task in bounds sanity_reads sanity_writes; do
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
