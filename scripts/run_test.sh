#!/usr/bin/env bash
# Run one simulation and record its verdict
#
# Usage: run_test.sh NAME RESULT_DIR TIMEOUT_SECONDS COMMAND...
# A run passes only if it exits 0 within the time limit, prints a line "TEST PASSED" and no line
# "TEST FAILED". The verdict goes to RESULT_DIR/NAME.result and the output to RESULT_DIR/NAME.log.
set -uo pipefail

name=$1
result_dir=$2
time_limit=$3
shift 3

mkdir -p "$result_dir"
log=$result_dir/$name.log
result=$result_dir/$name.result
rm -f "$result"

echo "run  $name"
start=$(date +%s)
timeout --kill-after=10 "$time_limit" "$@" >"$log" 2>&1
status=$?
seconds=$(( $(date +%s) - start ))

if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
  verdict="FAIL time limit of ${time_limit} s"
elif [ "$status" -ne 0 ]; then
  verdict="FAIL exit status $status"
elif grep -qx 'TEST FAILED' "$log"; then
  verdict="FAIL printed TEST FAILED"
elif ! grep -qx 'TEST PASSED' "$log"; then
  verdict="FAIL no TEST PASSED line"
else
  verdict="PASS"
fi

echo "$verdict" >"$result"
echo "done $name: $verdict (${seconds} s, log $log)"
exit 0
