#!/usr/bin/env bash
# usage: run.sh case out_dir case_command
#        run.sh seed out_dir build_dir timeout plusargs seed...
# The case step empties out_dir and generates out_dir/case with case_command (run with the folder
# as its last argument). The seed step runs the binary of build_dir on that case once per seed,
# one after the other, and writes out_dir/<seed>/result.
set -uo pipefail

step=${1:-}
out=${2:-}

result() {
  mkdir -p "$out/$1"
  echo "$2" >"$out/$1/result"
}

case $step in
  case)
    case_command=$3
    rm -rf "$out"
    mkdir -p "$out"
    TIMEFORMAT='case %R %U %S'
    # shellcheck disable=SC2086
    { time $case_command "$out/case" >"$out/case.log" 2>&1; } 2>"$out/case.time"
    code=$?
    if ((code == 0)); then
      echo PASS >"$out/case.status"
    else
      echo "FAIL case generation, see $out/case.log" >"$out/case.status"
    fi
    exit 0
    ;;
  seed) ;;
  *)
    echo "run.sh: unknown step '$step'"
    exit 1
    ;;
esac

build=$3
timeout_s=$4
plusargs=$5
shift 5
seeds=("$@")

mkdir -p "$out"
if ((${#seeds[@]} == 0)); then
  result none "FAIL no seed listed"
  exit 0
fi

status=$(head -n 1 "$build/status" 2>/dev/null || echo "FAIL no build status in $build")
if [[ $status == PASS ]]; then
  status=$(head -n 1 "$out/case.status" 2>/dev/null || echo "FAIL no case generated in $out")
fi
if [[ $status != PASS ]]; then
  for seed in "${seeds[@]}"; do result "$seed" "$status"; done
  exit 0
fi

case_dir=$(cd "$out/case" && pwd)
sim=$(cd "$build" && pwd)/obj/sim
TIMEFORMAT='run %R %U %S'
for seed in "${seeds[@]}"; do
  rm -rf "${out:?}/$seed"
  mkdir -p "$out/$seed"
  log=$out/$seed/run.log
  # shellcheck disable=SC2086
  {
    time {
      (cd "$out/$seed" && timeout "$timeout_s" "$sim" +verilator+seed+"$seed" \
        +verilator+rand+reset+2 +case="$case_dir" $plusargs </dev/null) >"$log" 2>&1
    }
    code=$?
  } 2>"$out/$seed/time"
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

  # a mutant needs only one failing seed
  verdict=$(head -n 1 "$out/$seed/result")
  if [[ -n ${STOP_AT_FAILURE:-} && $verdict == FAIL* && $verdict != *time-out* ]]; then
    for rest in "${seeds[@]}"; do
      [[ -f $out/$rest/result ]] || result "$rest" "SKIP after the failure of seed $seed"
    done
    break
  fi
done
