#!/usr/bin/env bash
# Apply a mutant of the table to a copy of the tree and run its test
#
# These are deliberate test bugs. A mutant is killed when its test fails,
# including by the testbench's cycle watchdog. A build error or a wall-clock
# time-out is not a kill and fails the summary. A row whose test column reads
# "equiv" is proved equivalent to the RTL by its miter in dv/formal/equiv. Rows whose test column is
# "pending" belong to units whose tests do not pass yet and are listed, not run.
#
# Usage: mutants.sh list | run OUT ID | summary OUT. make mutants builds the
# benches in the main tree first, so that each copy takes the files that its
# line does not change from the compiler cache, and runs one job per mutant.
set -uo pipefail
mode=${1:?usage: mutants.sh list | run OUT ID | summary OUT}
table=dv/mutants.tsv
[ -f "$table" ] || { echo "mutants: no table $table" >&2; exit 1; }

# Read one row of the table into its fields
read_row() {
  IFS=$'\t' read -r id file line kind old new test waiver
}

# Print the rows below the header
rows() {
  tail -n +2 "$table" | grep -v '^$'
}

# List the rows to run as ID:TEST
if [ "$mode" = list ]; then
  while read_row; do
    [ "$test" != pending ] && echo "$id:$test"
  done < <(rows)
  exit 0
fi

out=$(realpath -m "${2:?mutants.sh: no output folder}")
mkdir -p "$out"
export CCACHE_DIR=${CCACHE_DIR:-$out/ccache}

# Build and run one mutant, printing its result line
mutant_result() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy=$out/$id

  # Prove a row whose fault no port can see equivalent instead of running a test
  if [ "$test" = equiv ]; then
    if bash dv/formal/equiv/run.sh "$out/equiv" "$id" > "$out/$id.equiv.log" 2>&1; then
      echo "$id EQUIVALENT by dv/formal/equiv"
    else
      echo "$id ERROR equivalence not proved"
    fi
    return
  fi
  rm -rf "$copy"
  mkdir -p "$copy"
  tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$copy"
  if ! python3 dv/scripts/mutant_apply.py apply "$copy/$file" "$line" "$old" "$new" > "$out/$id.apply.log"; then
    echo "$id ERROR line gone ($file:$line)"
    return
  fi
  local build
  build=$(make -C "$copy" -s --no-print-directory "print-build-$test")
  if [ -z "$build" ]; then
    echo "$id ERROR no run named $test"
    return
  fi
  # Build with the coverage setting of the benches in the main tree, whose compiled files are in
  # the cache, and with one compiler job, because make counts each mutant as one job
  if ! make -C "$copy" --no-print-directory BUILD=build COVERAGE="${COVERAGE:-0}" BUILD_JOBS=1 \
    "build/sim/$build/V$build" > "$out/$id.build.log" 2>&1; then
    echo "$id ERROR build failed"
    return
  fi
  mkdir -p "$copy/build/runs"
  make -C "$copy" --no-print-directory BUILD=build "build/runs/$test.result" > "$out/$id.run.log" 2>&1
  local status
  status=$(cat "$copy/build/runs/$test.result" 2>/dev/null || echo MISSING)
  case $status in
    FAIL)
      if grep -q "wall-clock time-out" "$copy/build/runs/$test.log"; then
        echo "$id ERROR wall-clock time-out"
      else
        echo "$id KILLED by $test"
      fi ;;
    PASS) echo "$id SURVIVED $test" ;;
    *) echo "$id ERROR run status $status" ;;
  esac
  rm -rf "$copy/build/sim"
}

# Run one mutant, record its result and print it
if [ "$mode" = run ]; then
  wanted=${3:?mutants.sh: no mutant id}
  found=0
  while read_row; do
    if [ "$id" = "$wanted" ]; then
      found=1
      break
    fi
  done < <(rows)
  started=$SECONDS
  rm -f "$out/$wanted.result"
  if [ $found = 0 ]; then
    echo "$wanted ERROR not in $table" > "$out/$wanted.result"
  else
    mutant_result "$id" "$file" "$line" "$old" "$new" "$test" > "$out/$wanted.result"
  fi
  echo "$(cat "$out/$wanted.result") ($((SECONDS - started)) s)"
  exit 0
fi

[ "$mode" = summary ] || { echo "mutants: unknown mode $mode"; exit 1; }
command -v ccache > /dev/null || echo "== mutants: ccache not installed, so every mutant built its bench in full"

# Report every row, including the pending ones, and fail on a survivor or an error
echo "== mutants: summary of the deliberate test bugs in $table"
killed=0 survived=0 errors=0 pending=0 waived=0 equivalent=0
while read_row; do
  if [ "$test" = "pending" ]; then
    result="$id PENDING unit tests not passing yet"
  else
    result=$(cat "$out/$id.result" 2>/dev/null || echo "$id ERROR no result")
  fi
  if [[ "$result" == *SURVIVED* ]] && [ -n "${waiver:-}" ]; then
    result="$result (waived: $waiver)"
    waived=$((waived + 1))
  fi
  echo "$result"
  case $result in
    *KILLED*) killed=$((killed + 1)) ;;
    *EQUIVALENT*) equivalent=$((equivalent + 1)) ;;
    *waived*) ;;
    *SURVIVED*) survived=$((survived + 1)) ;;
    *PENDING*) pending=$((pending + 1)) ;;
    *) errors=$((errors + 1)) ;;
  esac
done < <(rows)
echo "mutants: $killed killed, $equivalent proved equivalent, $survived survived, $waived waived, $errors errors, $pending pending"
[ $survived -eq 0 ] && [ $errors -eq 0 ] && [ $waived -le 2 ]
