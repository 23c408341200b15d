#!/usr/bin/env bash
# usage: summary.sh results_dir known_failing_file test_name...
set -uo pipefail

results=$1
known_file=$2
shift 2

declare -A known=()
if [[ -f $known_file ]]; then
  while read -r name reason; do
    [[ -z $name || $name == \#* ]] && continue
    if [[ -z $reason ]]; then
      echo "test: $known_file lists $name without a reason"
      exit 1
    fi
    known[$name]=$reason
  done <"$known_file"
fi

known_reason() {
  local name=$1
  while [[ -n $name ]]; do
    if [[ -n ${known[$name]:-} ]]; then
      echo "${known[$name]}"
      return 0
    fi
    [[ $name == */* ]] || break
    name=${name%/*}
  done
  return 1
}

passed=0
failed=0
blocking=0
for name in "$@"; do
  file=$results/$name/result
  if [[ -f $file ]]; then
    verdict=$(head -n 1 "$file")
  else
    verdict="FAIL no result"
  fi

  if [[ $verdict == PASS ]]; then
    passed=$((passed + 1))
    if reason=$(known_reason "$name"); then
      echo "PASS  $name (listed as known failing: $reason)"
    else
      echo "PASS  $name"
    fi
  else
    failed=$((failed + 1))
    if reason=$(known_reason "$name"); then
      echo "FAIL  $name: ${verdict#FAIL } (known: $reason)"
    else
      echo "FAIL  $name: ${verdict#FAIL }"
      blocking=$((blocking + 1))
    fi
  fi
done

if (($# == 0)); then
  echo "test: the test list is empty"
  blocking=1
fi

echo "$passed passed, $failed failed"
((blocking == 0))
