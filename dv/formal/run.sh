#!/usr/bin/env bash
# SymbiYosys proofs of the state streamer, its failed-write map, the time base and the pulse compressor
set -u
out=${1:?usage: run.sh OUTPUT_DIR [TASK...]}
shift
mkdir -p "$out"
out=$(cd "$out" && pwd)
here=$(cd "$(dirname "$0")" && pwd)
export TMPDIR=/tmp

# Run up to FORMAL_JOBS tasks at once, each within FORMAL_TIMEOUT seconds of wall time, or
# within its own longer limit below
jobs=${FORMAL_JOBS:-$(nproc)}
if [ "$jobs" -gt 8 ]; then
  jobs=8
fi
limit=${FORMAL_TIMEOUT:-480}
declare -A limit_of=(
  [order]=${FORMAL_TIMEOUT_LONG:-1800}
  [reach_refused]=${FORMAL_TIMEOUT_LONG:-1800}
  [once]=${FORMAL_TIMEOUT_ONCE:-2400}
  [reach_once]=${FORMAL_TIMEOUT_ONCE:-2400}
  [pc_buffer]=${FORMAL_TIMEOUT_PC_BUFFER:-3600}
  [pc_latency]=${FORMAL_TIMEOUT_LONG:-1800}
  [time_base_place_bmc]=${FORMAL_TIMEOUT_LONG:-1800}
)
# With bmc3 alone, the compressor's buffer proof needed about 40 s a step near its depth of 130 beside
# other jobs. In continuous integration it took 1,210 s on one machine and 1,491 s on a slower one,
# where the latency proof took 617 s. Both limits leave twice that, although both proofs now merge
# equivalent registers first and took 199 to 258 s and 83 to 90 s beside one other job.
# reach_once runs the exactly-once harness to the depth of once, and in one continuous-integration
# run on a machine that ran every job about twice as slowly it had no result within 480 s.
# The time base's placement check to depth 79 took 258 to 313 s beside one other job, and ran past
# 480 s in a continuous-integration run beside the gate-level simulations.

if ! command -v sby > /dev/null; then
  echo "FAIL: sby not found"
  exit 1
fi

# Name each task with its sby file
declare -A file_of=(
  [order]=streamer.sby
  [sanity_reads]=streamer.sby
  [sanity_writes]=streamer.sby
  [reach_drop]=streamer.sby
  [reach_refused]=streamer.sby
  [once]=streamer_once.sby
  [reach_once]=streamer_once.sby
  [once_tight]=streamer_once.sby
  [once_prove]=streamer_once.sby
  [once_induct]=streamer_once.sby
  [map]=streamer_map.sby
  [reach_hit]=streamer_map.sby
  [reach_map_stale]=streamer_map.sby
  [map_bit]=fail_map.sby
  [map_queue]=fail_map.sby
  [reach_set]=fail_map.sby
  [reach_full]=fail_map.sby
  [time_base]=time_base.sby
  [time_base_prove]=time_base.sby
  [time_base_exact]=time_base.sby
  [reach_step_back]=time_base.sby
  [reach_rollover]=time_base.sby
  [reach_addend]=time_base.sby
  [time_base_place]=time_base.sby
  [time_base_place_bmc]=time_base.sby
  [reach_place]=time_base.sby
  [time_base_interval_hit]=time_base.sby
  [pc_latency]=compress.sby
  [pc_buffer]=compress.sby
  [pc_queue]=compress.sby
  [reach_pc_output]=compress.sby
  [reach_pc_queue]=compress.sby
  [reach_pc_pair]=compress.sby
  [pc_latency_prove]=compress.sby
)
# Tasks that fail on a listed known issue: a counterexample is reported as XFAIL, and any other
# outcome than a counterexample or a pass is still a failure
declare -A known_issue=()
# Leave out the tasks that are run only by name: the unbounded pdr proof once_prove, the
# short-pulse streamer harness and the compressor's k-induction attempt pc_latency_prove, which do
# not finish within the limit. The longest go first.
order=(once pc_buffer pc_queue reach_once order reach_refused once_induct pc_latency time_base_place_bmc
  time_base_exact time_base time_base_interval_hit time_base_place reach_pc_queue sanity_writes
  time_base_prove reach_place reach_pc_output reach_step_back reach_rollover
  once_tight reach_pc_pair reach_drop sanity_reads map_bit reach_addend map_queue reach_set reach_full)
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

# Run one task in its own folder. sby exits 0 only when the result is the expected one, and the
# sanity and reach tasks expect to fail on their deliberately false assertion.
run_task() {
  local task=$1
  local start
  local seconds=${limit_of[$task]:-$limit}
  start=$(date +%s)
  rm -rf "${out:?}/$task" "$out/$task.rc" "$out/$task.time"
  echo "== formal: start $task"
  (cd "$here" && timeout --kill-after=20 "$seconds" sby -f -d "$out/$task" "${file_of[$task]}" "$task") \
    > "$out/$task.log" 2>&1
  echo $? > "$out/$task.rc"
  echo $(($(date +%s) - start)) > "$out/$task.time"
  echo "== formal: end $task"
}

running=0
for task in "${tasks[@]}"; do
  if [ $running -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
  run_task "$task" &
  running=$((running + 1))
done
wait

# Report every task; a time-out, an undecided proof or a missing result is a failure
failures=0
for task in "${tasks[@]}"; do
  rc=$(cat "$out/$task.rc" 2> /dev/null || echo missing)
  seconds=$(cat "$out/$task.time" 2> /dev/null || echo "?")
  done_line=$(grep -oE 'DONE \([A-Z]+, rc=[0-9]+\)' "$out/$task.log" 2> /dev/null | tail -1)
  status=$(echo "$done_line" | sed -E 's/DONE \(([A-Z]+),.*/\1/')
  if [ "$rc" = 124 ] || [ "$rc" = 137 ]; then
    echo "FAIL $task: time-out, no result within ${limit_of[$task]:-$limit} s"
  elif [ -z "$done_line" ]; then
    echo "FAIL $task: rc $rc, no result in the log"
  elif [ -n "${known_issue[$task]:-}" ] && [ "$status" = FAIL ]; then
    echo "XFAIL $task: known issue, ${known_issue[$task]}, ${seconds} s"
  elif [ -n "${known_issue[$task]:-}" ] && [ "$rc" = 0 ] && [ "$status" = PASS ]; then
    echo "XPASS $task: the known issue no longer shows, ${seconds} s"
  elif [ "$rc" = 0 ] && [ "$status" = PASS ]; then
    echo "PASS $task: ${seconds} s"
  elif [ "$rc" = 0 ] && [ "$status" = FAIL ]; then
    echo "PASS $task: failed as it must, ${seconds} s"
  else
    case $status in
      UNKNOWN) reason="undecided (UNKNOWN)" ;;
      TIMEOUT) reason="time-out (TIMEOUT)" ;;
      FAIL) reason="assertion failed" ;;
      PASS) reason="passed where it must fail" ;;
      *) reason="$status" ;;
    esac
    echo "FAIL $task: $reason, rc $rc, ${seconds} s"
  fi
done | tee "$out/summary.txt"

failures=$(grep -c '^FAIL' "$out/summary.txt")
if [ "$failures" -ne 0 ]; then
  echo "formal: $failures failed"
  exit 1
fi
echo "formal: all passed"
