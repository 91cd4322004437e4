#!/usr/bin/env bash
# Run one simulation and record PASS, FAIL, XFAIL or XPASS
set -u
name=$1 bin=$2 args=$3 xfail=$4 post=$5 dir=$6
log=$dir/$name.log
coverage=$dir/$name.cov.dat
echo "== run $name"
mkdir -p "$dir"
rm -rf "$coverage" "$dir/$name.result" "$dir/$name.time" "${dir:?}/${name:?}"
started=$SECONDS
status=FAIL
own_check_failed=0
if [ ! -x "$bin" ]; then
  echo "missing binary $bin" > "$log"
else
  # shellcheck disable=SC2086
  timeout "${RUN_TIMEOUT:-1500}" "$bin" +verilator+rand+reset+2 +verilator+seed+7 +verilator+coverage+file+"$coverage" $args +dump_dir=$dir/$name > "$log" 2>&1
  rc=$?
  [ $rc -eq 124 ] && echo "run.sh: wall-clock time-out" >> "$log"
  if [ $rc -eq 0 ] && grep -q "^TEST PASSED" "$log" && ! grep -q -E "^(TEST FAILED|%Error|%Fatal)" "$log"; then
    status=PASS
  fi

  # Accept a known issue only as the test's own failed check, never a time-out, crash or assertion
  if [ $rc -ne 124 ] && grep -q "^TEST FAILED" "$log" && ! grep -q -E "^(%Error|%Fatal)" "$log"; then
    own_check_failed=1
  fi
  if [ $status = PASS ] && [ -n "$post" ]; then
    mkdir -p "$dir/$name"
    if ! (eval "$post") >> "$log" 2>&1; then
      status=FAIL
    fi
  fi
fi
if [ -n "$xfail" ]; then
  if [ $status = PASS ]; then
    status=XPASS
  elif [ $own_check_failed = 1 ]; then
    status=XFAIL
  else
    echo "run.sh: a known issue that failed in another way than its own check" >> "$log"
  fi
fi
echo "$status" > "$dir/$name.result"
echo "$((SECONDS - started))" > "$dir/$name.time"
echo "== $name: $status ($((SECONDS - started)) s)"
[ $status = FAIL ] && tail -20 "$log"
exit 0
