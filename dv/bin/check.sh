#!/usr/bin/env bash
# Usage: check.sh RESULT ID SECONDS PASS_LINE -- COMMAND...
# Runs COMMAND with a time limit and writes one line "ID PASS (N s)" or "ID FAIL reason (N s)" to
# RESULT, where N is the wall-clock time of the run. With a PASS_LINE the log must also hold a line
# that starts with it.
set -u
result=$1
id=$2
limit=$3
expect=$4
shift 5

mkdir -p "$(dirname "$result")"
log=${result%.result}.log
start=$(date +%s)
timeout --kill-after=10 "$limit" "$@" > "$log" 2>&1
status=$?
seconds=$(( $(date +%s) - start ))

if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
  verdict="FAIL time-out after ${limit} s"
elif [ "$status" -ne 0 ]; then
  verdict="FAIL exit status $status"
elif [ -n "$expect" ] && ! grep -q "^$expect" "$log"; then
  verdict="FAIL no '$expect' line"
else
  verdict="PASS"
fi
echo "$id $verdict ($seconds s)" > "$result"
