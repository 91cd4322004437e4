#!/usr/bin/env bash
# Summarize the runs and fail on any unexpected failure
set -u
dir=$1
shift
pass=0 fail=0 xfail=0 xpass=0
for name in "$@"; do
  status=$(cat "$dir/$name.result" 2>/dev/null || echo FAIL)
  seconds=$(cat "$dir/$name.time" 2>/dev/null || echo "?")
  printf '%-32s %-6s %6s s\n' "$name" "$status" "$seconds"
  case $status in
    PASS) pass=$((pass + 1)) ;;
    XFAIL) xfail=$((xfail + 1)) ;;
    XPASS) xpass=$((xpass + 1)); pass=$((pass + 1)) ;;
    *) fail=$((fail + 1)) ;;
  esac
done
echo "known issues failing as listed: $xfail, known issues now passing: $xpass"
echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
