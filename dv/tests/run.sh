#!/usr/bin/env bash
# usage: run.sh out_dir build_dir case_command timeout plusargs seed...
# Generates the case folder with case_command (run with the folder as its last argument), then
# runs the binary of build_dir once per seed. Each seed gets out_dir/<seed>/result.
set -uo pipefail

out=$1
build=$2
case_command=$3
timeout_s=$4
plusargs=$5
shift 5
seeds=("$@")

rm -rf "$out"
mkdir -p "$out"

result() {
  mkdir -p "$out/$1"
  echo "$2" >"$out/$1/result"
}

if ((${#seeds[@]} == 0)); then
  result none "FAIL no seed listed"
  exit 0
fi

status=$(head -n 1 "$build/status" 2>/dev/null || echo "FAIL no build status in $build")
if [[ $status != PASS ]]; then
  for seed in "${seeds[@]}"; do result "$seed" "$status"; done
  exit 0
fi

# shellcheck disable=SC2086
if ! $case_command "$out/case" >"$out/case.log" 2>&1; then
  for seed in "${seeds[@]}"; do result "$seed" "FAIL case generation, see $out/case.log"; done
  exit 0
fi

case_dir=$(cd "$out/case" && pwd)
sim=$(cd "$build" && pwd)/obj/sim
for seed in "${seeds[@]}"; do
  mkdir -p "$out/$seed"
  log=$out/$seed/run.log
  # shellcheck disable=SC2086
  (cd "$out/$seed" && timeout "$timeout_s" "$sim" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 +case="$case_dir" $plusargs </dev/null) \
    >"$log" 2>&1
  code=$?
  if ((code == 124)); then
    result "$seed" "FAIL time-out after ${timeout_s} s"
  elif ((code != 0)); then
    result "$seed" "FAIL exit status $code"
  elif grep -qE '%Error|\bFAIL(ED|URE)?\b|^ERROR' "$log"; then
    result "$seed" "FAIL error line in log"
  elif ! grep -qE '\bPASS(ED)?\b' "$log"; then
    result "$seed" "FAIL no PASS line"
  else
    result "$seed" "PASS"
  fi
done
