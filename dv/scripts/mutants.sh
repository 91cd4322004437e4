#!/usr/bin/env bash
# Apply each mutant of the table to a copy of the tree and run its test
#
# These are deliberate test bugs. A mutant is killed when its test fails,
# including by the testbench's cycle watchdog. A build error or a wall-clock
# time-out is not a kill and fails this target. Rows whose test column is
# "pending" belong to units whose tests do not pass yet and are listed, not run.
set -uo pipefail
out=$(realpath -m "${1:-build/mutants}")
table=dv/mutants.tsv
jobs=${MUTANT_JOBS:-$(nproc)}
mkdir -p "$out"

[ -f "$table" ] || { echo "mutants: no table $table"; exit 1; }

# Share one compiler cache across the copies, so each mutant recompiles only what its line changed
export CCACHE_DIR=${CCACHE_DIR:-$out/ccache}
if command -v ccache > /dev/null; then
  export SPLIT_BUILD=1
else
  echo "== mutants: ccache not installed, so every mutant builds its bench in full"
fi

# Build and run one mutant, printing its result line
mutant_result() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 out=$7
  local copy=$out/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$copy"
  if ! python3 dv/scripts/mutant_apply.py apply "$copy/$file" "$line" "$old" "$new" > "$out/$id.apply.log"; then
    echo "$id ERROR line gone ($file:$line)"
    return
  fi
  local build
  build=$(make -C "$copy" -s --no-print-directory "print-build-$test")
  if ! make -C "$copy" --no-print-directory BUILD=build "build/sim/$build/V$build" > "$out/$id.build.log" 2>&1; then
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

# Record the result and print it as soon as the mutant finishes
run_one() {
  local id=$1 out=$7
  local started=$SECONDS
  mutant_result "$@" > "$out/$id.result"
  echo "$(cat "$out/$id.result") ($((SECONDS - started)) s)"
}
export -f mutant_result run_one

# Build every bench that a mutant needs once, unchanged, to fill the cache
if [ "${SPLIT_BUILD:-0}" = 1 ]; then
  builds=$(tail -n +2 "$table" | awk -F'\t' '$7 != "pending" { print $7 }' | sort -u |
    while read -r test; do make -s --no-print-directory "print-build-$test"; done | sort -u)
  echo "== mutants: fill the compiler cache with" $builds
  started=$SECONDS
  if ! make --no-print-directory -j"$jobs" BUILD="$out/base" \
    $(for b in $builds; do echo "$out/base/sim/$b/V$b"; done) > "$out/base.log" 2>&1; then
    tail -40 "$out/base.log"
    echo "mutants: the unchanged benches do not build"
    exit 1
  fi
  echo "== mutants: cache filled in $((SECONDS - started)) s"
fi

echo "== mutants: deliberate test bugs from $table"
tail -n +2 "$table" | while IFS=$'\t' read -r id file line kind old new test waiver; do
  if [ "$test" = "pending" ]; then
    echo "$id PENDING unit tests not passing yet" > "$out/$id.result"
    continue
  fi
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test" "$out"
done | xargs -0 -n 7 -P "$jobs" bash -c 'run_one "$@"' _

echo "== mutants: summary"
killed=0 survived=0 errors=0 pending=0 waived=0
while IFS=$'\t' read -r id file line kind old new test waiver; do
  [ "$id" = id ] && continue
  result=$(cat "$out/$id.result" 2>/dev/null || echo "$id ERROR no result")
  if [[ "$result" == *SURVIVED* ]] && [ -n "${waiver:-}" ]; then
    result="$result (waived: $waiver)"
    waived=$((waived + 1))
  fi
  echo "$result"
  case $result in
    *KILLED*) killed=$((killed + 1)) ;;
    *waived*) ;;
    *SURVIVED*) survived=$((survived + 1)) ;;
    *PENDING*) pending=$((pending + 1)) ;;
    *) errors=$((errors + 1)) ;;
  esac
done < "$table"
echo "mutants: $killed killed, $survived survived, $waived waived, $errors errors, $pending pending"
[ $survived -eq 0 ] && [ $errors -eq 0 ] && [ $waived -le 2 ]
