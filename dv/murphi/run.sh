#!/usr/bin/env bash
# Murphi models of the state streamer protocol
#
# Needs rumur (Debian package rumur) and gcc on PATH. This script installs
# nothing and fails when either is missing.
set -u
out=${1:?usage: run.sh OUTPUT_DIR}
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$out"

for tool in rumur gcc; do
  if ! command -v "$tool" > /dev/null; then
    echo "FAIL: $tool not found"
    exit 1
  fi
done

failures=0

# Build and run one model with the named switches set; expect is "pass" or the error it must find
check() {
  local model=$1 name=$2 fault=$3 expect=$4
  local src=$out/$name.m
  cp "$here/$model.m" "$src"
  for switch in $fault; do
    sed -i "s/^  $switch: false;/  $switch: true;/" "$src"
    if ! grep -q "^  $switch: true;" "$src"; then
      echo "FAIL $name: switch $switch not found"
      failures=$((failures + 1))
      return
    fi
  done

  echo "== $name"
  if ! rumur --threads 2 --deadlock-detection stuck --output "$out/$name.c" "$src" > "$out/$name.rumur.log" 2>&1 \
     || ! gcc -std=gnu11 -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread > "$out/$name.gcc.log" 2>&1; then
    echo "FAIL $name: model did not build"
    failures=$((failures + 1))
    return
  fi

  local start=$SECONDS rc
  timeout 300 "$out/$name" > "$out/$name.log" 2>&1
  rc=$?
  local states
  states=$(grep -E "^\s*[0-9]+ states, [0-9]+ rules fired" "$out/$name.log" | tail -1 | sed -e 's/^\s*//' -e 's/\.$//')
  if [ $rc -eq 124 ]; then
    echo "FAIL $name: over 300 s"
    failures=$((failures + 1))
  elif [ "$expect" = pass ]; then
    if [ $rc -eq 0 ] && grep -q "No error found" "$out/$name.log"; then
      echo "PASS $name: $states, $((SECONDS - start)) s"
    else
      echo "FAIL $name: $(grep -m1 -E 'failed|deadlock|Assertion' "$out/$name.log")"
      failures=$((failures + 1))
    fi
  else
    if grep -q -F "$expect" "$out/$name.log"; then
      echo "PASS $name: found \"$expect\" after $states"
    else
      echo "FAIL $name: expected \"$expect\", got rc $rc"
      failures=$((failures + 1))
    fi
  fi
}

# Product models
check axi_messages axi_messages "" pass
check record_pipeline record_pipeline "" pass

# Deliberate faults, each of which must be caught
check axi_messages axi_reset_alone ResetAloneAnyTime "idle leaves nothing in flight"
check axi_messages axi_w_waits_aw WWaitsForAwReady "drain can always reach idle"
check record_pipeline pipe_no_map IgnoreFailedWriteMap "stale record accepted as hit"
check record_pipeline pipe_okay_clears OkayAlwaysClears "clear map bit means memory is current"
check record_pipeline pipe_okay_clears_e2e "OkayAlwaysClears SkipMapInvariant" "stale record accepted as hit"
check record_pipeline pipe_supersede_issued SupersedeIssuedOnly "clear map bit means memory is current"
check record_pipeline pipe_supersede_issued_e2e "SupersedeIssuedOnly SkipMapInvariant" "stale record accepted as hit"
check record_pipeline pipe_no_raw NoReadAfterWrite "stale record accepted as hit"

if [ $failures -ne 0 ]; then
  echo "model: $failures failed"
  exit 1
fi
echo "model: all passed"
