#!/usr/bin/env bash
# usage: verdict.sh exit_status log timeout_seconds
# Prints the verdict of one simulation run: PASS or a FAIL line.
set -uo pipefail

status=$1
log=$2
timeout_s=$3

if ((status == 124)); then
  echo "FAIL time-out after ${timeout_s} s"
elif ((status != 0)); then
  echo "FAIL exit status $status"
elif [[ ! -f $log ]]; then
  echo "FAIL no log"
elif grep -qE '%Error|\bFAIL(ED|URE)?\b|^ERROR' "$log"; then
  echo "FAIL error line in log"
elif ! grep -qE '\bPASS(ED)?\b' "$log"; then
  echo "FAIL no PASS line"
else
  echo "PASS"
fi
