#!/usr/bin/env bash
# Run one simulation and record its verdict
set -uo pipefail

# Read the options
# --errors takes the simulator's error line as an extended regular expression (one line per error),
# and --fail-status the exit status the simulator gives a run that printed one (0 if unchanged).
error_line=""
fail_status=0
while [ $# -gt 0 ]; do
  case "$1" in
    --errors) error_line=$2; shift 2 ;;
    --fail-status) fail_status=$2; shift 2 ;;
    *) break ;;
  esac
done

# Take NAME RESULT_DIR TIMEOUT_SECONDS COMMAND...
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

# Decide the verdict
# TEST FAILED with status 0 or the failing status is the testbench's own verdict. A pass needs exit
# status 0 in time, a TEST PASSED line and neither TEST FAILED nor an error line.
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
