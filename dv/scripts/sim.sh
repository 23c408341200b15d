#!/usr/bin/env bash
# usage: sim.sh out_dir file_list top timeout "verilator flags" "waived warnings" "plusargs" seed...
set -uo pipefail

out=$1
list=$2
top=$3
timeout_s=$4
flags=$5
waived=$6
plusargs=$7
shift 7
seeds=("$@")

rm -rf "$out"
mkdir -p "$out"

result() {
  mkdir -p "$out/$1"
  echo "$2" >"$out/$1/result"
}

if ((${#seeds[@]} == 0)); then
  result none "FAIL no seed listed"
  echo "sim: no seed listed for $out"
  exit 1
fi

# an unknown bench name arrives here with no top module and no file list
if [[ -z $top || ! -f $list ]]; then
  for seed in "${seeds[@]}"; do
    result "$seed" "FAIL missing top module or file list $list"
  done
  echo "sim: no bench for $out, missing top module or file list $list"
  exit 1
fi

waive_flags=()
for warning in $waived; do
  waive_flags+=("-Wno-$warning")
done

# shellcheck disable=SC2086
if ! dv/scripts/verilate.sh "$out/obj" "$top" --assert --x-assign unique --x-initial unique \
  --timescale 1ns/1ps ${COVERAGE_FLAGS:-} rtl/lint/verilator.vlt -f "$list" \
  "${waive_flags[@]}" $flags >"$out/build.log" 2>&1; then
  for seed in "${seeds[@]}"; do
    result "$seed" "FAIL build error, see $out/build.log"
  done
  echo "sim: build error, see $out/build.log"
  exit 1
fi

if [[ ! -x $out/obj/sim ]]; then
  for seed in "${seeds[@]}"; do
    result "$seed" "FAIL no simulator binary in $out/obj"
  done
  echo "sim: no simulator binary in $out/obj"
  exit 1
fi

# seeds run side by side, each in its own folder
run_seed() {
  local seed=$1
  mkdir -p "$out/$seed"
  local log=$out/$seed/run.log
  local TIMEFORMAT='run %R %U %S' status
  # shellcheck disable=SC2086
  {
    time {
      (cd "$out/$seed" && timeout "$timeout_s" ../obj/sim +verilator+seed+"$seed" \
        +verilator+rand+reset+2 $plusargs </dev/null) >"$log" 2>&1
    }
    status=$?
  } 2>"$out/$seed/time"
  result "$seed" "$(dv/scripts/verdict.sh "$status" "$log" "$timeout_s")"
}

# exits 1 unless every seed passed
verdicts() {
  local seed failed=0
  for seed in "${seeds[@]}"; do
    if [[ $(head -n 1 "$out/$seed/result" 2>/dev/null) != PASS ]]; then
      echo "sim: seed $seed of $out: $(head -n 1 "$out/$seed/result" 2>/dev/null || echo 'FAIL no result')"
      failed=1
    fi
  done
  return "$failed"
}

# With STOP_AT_FAILURE set the seeds run one at a time, and a seed that fails other than by a
# time-out ends the run, because a mutant needs only one failing seed. Each run also ends at its
# first error.
if [[ -n ${STOP_AT_FAILURE:-} ]]; then
  plusargs="$plusargs +stop_on_error"
  for index in "${!seeds[@]}"; do
    run_seed "${seeds[$index]}"
    verdict=$(head -n 1 "$out/${seeds[$index]}/result")
    if [[ $verdict == FAIL* && $verdict != *time-out* ]]; then
      for seed in "${seeds[@]:index+1}"; do
        result "$seed" "SKIP after the failure of seed ${seeds[$index]}"
      done
      break
    fi
  done
  verdicts
  exit
fi

cores=$(nproc)
jobs=${SIM_SEED_JOBS:-$((cores < 3 ? cores : 3))}
running=0
for seed in "${seeds[@]}"; do
  if ((running >= jobs)); then
    wait -n
    running=$((running - 1))
  fi
  run_seed "$seed" &
  running=$((running + 1))
done
wait
verdicts
