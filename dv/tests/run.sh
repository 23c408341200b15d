#!/usr/bin/env bash
# usage: run.sh case out_dir case_command
#        run.sh seed out_dir build_dir timeout plusargs seed...
# The case step empties out_dir and generates out_dir/case with case_command (run with the folder
# as its last argument). The seed step runs the binary of build_dir on that case once per seed,
# one after the other, writes out_dir/<seed>/result and exits 1 unless every seed passed.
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

# a mutant needs only the first error
if [[ -n ${STOP_AT_FAILURE:-} ]]; then
  plusargs="$plusargs +stop_on_error"
fi

mkdir -p "$out"
if ((${#seeds[@]} == 0)); then
  result none "FAIL no seed listed"
  echo "run.sh: no seed listed for $out"
  exit 1
fi

status=$(head -n 1 "$build/status" 2>/dev/null || echo "FAIL no build status in $build")
if [[ $status == PASS ]]; then
  status=$(head -n 1 "$out/case.status" 2>/dev/null || echo "FAIL no case generated in $out")
fi
if [[ $status == PASS && ! -x $build/obj/sim ]]; then
  status="FAIL no simulator binary in $build/obj"
fi
if [[ $status != PASS ]]; then
  for seed in "${seeds[@]}"; do result "$seed" "$status"; done
  echo "run.sh: $out: $status"
  exit 1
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
  result "$seed" "$(dv/scripts/verdict.sh "$code" "$log" "$timeout_s")"

  # a mutant needs only one failing seed
  verdict=$(head -n 1 "$out/$seed/result")
  if [[ -n ${STOP_AT_FAILURE:-} && $verdict == FAIL* && $verdict != *time-out* ]]; then
    for rest in "${seeds[@]}"; do
      [[ -f $out/$rest/result ]] || result "$rest" "SKIP after the failure of seed $seed"
    done
    break
  fi
done

failed=0
for seed in "${seeds[@]}"; do
  verdict=$(head -n 1 "$out/$seed/result" 2>/dev/null || echo "FAIL no result")
  if [[ $verdict != PASS ]]; then
    echo "run.sh: seed $seed of $out: $verdict"
    failed=1
  fi
done
exit "$failed"
