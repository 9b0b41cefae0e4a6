#!/usr/bin/env bash
# Check the Murphi models of rq_lsu with rumur, one line of verdict per model
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out="$root/build/model"
limit=300
mkdir -p "$out"

passed=0
failed=0

for name in lsu_msg lsu_pipe; do
  src="$root/model/$name.m"
  log="$out/$name.log"

  if ! rumur --deadlock-detection stuck --output "$out/$name.c" "$src" >"$out/$name.rumur.log" 2>&1; then
    echo "FAIL $name rumur did not translate the model (see $out/$name.rumur.log)"
    failed=$((failed + 1))
    continue
  fi
  if ! cc -O2 -mcx16 -pthread -o "$out/$name" "$out/$name.c" >"$out/$name.cc.log" 2>&1; then
    echo "FAIL $name the checker did not compile (see $out/$name.cc.log)"
    failed=$((failed + 1))
    continue
  fi

  start=$(date +%s)
  status=0
  timeout "$limit" "$out/$name" >"$log" 2>&1 || status=$?
  seconds=$(( $(date +%s) - start ))
  states=$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states, .*/\1/p' "$log" | tail -n 1)

  if [ "$status" -eq 124 ]; then
    echo "FAIL $name no verdict within $limit s"
    failed=$((failed + 1))
  elif grep -q "No error found" "$log" && [ "$status" -eq 0 ] && [ "${states:-0}" -gt 0 ]; then
    echo "PASS $name $states $seconds"
    passed=$((passed + 1))
  elif grep -q "error(s) found" "$log"; then
    reason=$(sed -n '/error trace for the error/{n;n;p;q}' "$log" | sed 's/^[[:space:]]*//')
    echo "FAIL $name ${reason:-error found} (trace in $log)"
    failed=$((failed + 1))
  else
    echo "FAIL $name no verdict, exit status $status (see $log)"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
