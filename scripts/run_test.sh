#!/usr/bin/env bash
# Run one simulation and record its verdict
#
# Usage: run_test.sh [--errors ERE] [--fail-status N] NAME RESULT_DIR TIMEOUT_SECONDS COMMAND...
# --errors is the simulator's error line (an extended regular expression, one per error), and
# --fail-status the exit status with which the simulator ends a run that printed one (0 if it does
# not change the status). A run passes only if it exits 0 within the time limit, prints a line
# "TEST PASSED", no line "TEST FAILED" and no error line. A run that printed "TEST FAILED" and exited
# with 0 or the failing status ended at the testbench's own verdict. The verdict goes to
# RESULT_DIR/NAME.result, the error lines to RESULT_DIR/NAME.failures and the output to
# RESULT_DIR/NAME.log.
set -uo pipefail

error_line=""
fail_status=0
while [ $# -gt 0 ]; do
  case "$1" in
    --errors) error_line=$2; shift 2 ;;
    --fail-status) fail_status=$2; shift 2 ;;
    *) break ;;
  esac
done

name=$1
result_dir=$2
time_limit=$3
shift 3

mkdir -p "$result_dir"
log=$result_dir/$name.log
result=$result_dir/$name.result
failures=$result_dir/$name.failures
rm -f "$result" "$failures"

echo "run  $name"
start=$(date +%s)
timeout --kill-after=10 "$time_limit" "$@" >"$log" 2>&1
status=$?
seconds=$(( $(date +%s) - start ))

# Error lines, kept for the known-issue pins; without a pattern none can be told apart, so none
# is written and a listed failure cannot match its pin
errors=0
if [ -n "$error_line" ]; then
  grep -E -- "$error_line" "$log" >"$failures"
  errors=$(wc -l <"$failures")
fi

if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
  verdict="FAIL time limit of ${time_limit} s"
elif [ "$status" -ne 0 ] && [ "$status" -ne "$fail_status" ]; then
  verdict="FAIL exit status $status"
elif grep -qx 'TEST FAILED' "$log"; then
  verdict="FAIL printed TEST FAILED"
elif [ "$errors" -gt 0 ]; then
  verdict="FAIL $errors error lines and no TEST FAILED line"
elif [ "$status" -ne 0 ]; then
  verdict="FAIL exit status $status"
elif ! grep -qx 'TEST PASSED' "$log"; then
  verdict="FAIL no TEST PASSED line"
else
  verdict="PASS"
fi

echo "$verdict" >"$result"
echo "done $name: $verdict (${seconds} s, log $log)"
exit 0
