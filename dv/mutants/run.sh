#!/usr/bin/env bash
# usage: run.sh [out_dir]
set -euo pipefail

cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
out=${1:-build/mutants}
tested=${2:-}
# rows side by side, each a make call with its own few jobs
row_jobs=${MUTANT_ROW_JOBS:-1}
jobs=${MUTANT_JOBS:-$((($(nproc) + row_jobs - 1) / row_jobs))}

if [[ ! -f $table ]]; then
  echo "mutants: $table is missing"
  exit 1
fi
mapfile -t all_rows < <(awk -F'\t' '!/^#/ && $1 != "id" && NF' "$table")
if ((${#all_rows[@]} == 0)); then
  echo "mutants: $table has no rows"
  exit 1
fi

# MUTANT_SET picks the rows: all, unit (those of unit benches), top (those of top-level tests) or
# the rows of one test
set_name=${MUTANT_SET:-all}
rows=()
left=()
for row in "${all_rows[@]}"; do
  test=$(cut -f8 <<<"$row")
  case $set_name in
    all) rows+=("$row") ;;
    unit) [[ $test == top_* ]] && left+=("${row%%$'\t'*}") || rows+=("$row") ;;
    top) [[ $test == top_* ]] && rows+=("$row") || left+=("${row%%$'\t'*}") ;;
    *) [[ $test == "$set_name" ]] && rows+=("$row") || left+=("${row%%$'\t'*}") ;;
  esac
done
if ((${#rows[@]} == 0)); then
  echo "mutants: no row in the $set_name set"
  exit 1
fi

declare -A waived=()
if [[ -f $waivers ]]; then
  while IFS=$'\t' read -r id reason; do
    [[ -z $id || $id == \#* ]] && continue
    if [[ -z ${reason// /} ]]; then
      echo "mutants: waiver of $id has no reason"
      exit 1
    fi
    waived[$id]=$reason
  done <"$waivers"
fi
# survivors that still need a test, reported as known issues without failing the run
known=dv/mutants/known_survivors.tsv
declare -A open_survivor=()
if [[ -f $known ]]; then
  while IFS=$'\t' read -r id reason; do
    [[ -z $id || $id == \#* ]] && continue
    if [[ -z ${reason// /} ]]; then
      echo "mutants: known survivor $id has no reason"
      exit 1
    fi
    open_survivor[$id]=$reason
  done <"$known"
fi

if ((${#waived[@]} > 2)); then
  echo "mutants: ${#waived[@]} waivers, at most two are allowed"
  exit 1
fi

rm -rf "$out"
mkdir -p "$out"

copy() {
  mkdir -p "$1"
  tar --exclude=./build --exclude=./.git -cf - . | tar -C "$1" -xf -
}

# Outcome of one test target in a tree: pass, fail, build or timeout. Mutant builds skip coverage
# and compile at -O0, because a build takes far longer than the few seeds run on it. MAKEFLAGS is
# cleared so that the overrides of the calling make do not reach the copy.
outcome() {
  local tree=$1 test=$2 timeout=$3
  shift 3
  if ! MAKEFLAGS= STOP_AT_FAILURE=1 SIM_OPT=-O0 make -C "$tree" --no-print-directory -j"$row_jobs" "$@" \
    "test-bench-$test" "${test}_TIMEOUT=$timeout" COVERAGE_FLAGS= \
    >"$tree/mutant.$test.log" 2>&1; then
    echo "error"
    return
  fi
  local results
  results=$(cat "$tree/build/test/$test"/*/result 2>/dev/null || true)
  if [[ -z $results ]]; then
    echo "error"
  elif grep -q 'build error' <<<"$results"; then
    echo "build"
  elif grep -v 'time-out' <<<"$results" | grep -q '^FAIL'; then
    echo "fail"
  elif grep -q 'time-out' <<<"$results"; then
    echo "timeout"
  else
    echo "pass"
  fi
}

# tests of the top-level build first, because their builds are the longest
mapfile -t tests < <(printf '%s\n' "${rows[@]}" | cut -f8 | sort -u |
  awk '{ print (/^top_/ ? 0 : 1) "\t" $0 }' | sort -s -t$'\t' -k1,1n | cut -f2)
mapfile -t queue < <(for test in "${tests[@]}"; do
  printf '%s\n' "${rows[@]}" | awk -F'\t' -v test="$test" '$8 == test'
done)

# A test that passed in the last make test, with nothing in rtl/ or dv/ changed since, needs no
# unmutated run of its own, and its longest seed there sets the time limit. The limit is wide,
# because that seed ran at -Os and a hung mutant must still reach the watchdog of the testbench,
# which waits 200,000 idle cycles.
tested_time() {
  local test=$1 dir
  [[ -n $tested && -f $tested/summary.txt && -d $tested/$test ]] || return 1
  [[ -z $(find rtl dv -type f -newer "$tested/summary.txt" -not -path '*/__pycache__/*' \
    -print -quit) ]] || return 1
  for dir in "$tested/$test"/*/; do
    [[ -f $dir/result ]] || continue
    [[ $(head -n 1 "$dir/result") == PASS && -f $dir/time ]] || return 1
  done
  cat "$tested/$test"/*/time 2>/dev/null | awk '
    $1 == "run" { runs++; if ($2 > longest) longest = $2 }
    END { if (!runs) exit 1; printf "%d\n", longest + 1 }'
}

declare -A limit=()
untested=()
for test in "${tests[@]}"; do
  if seconds=$(tested_time "$test"); then
    limit[$test]=$((10 * seconds + 900))
    echo "mutants: $test passed in $tested, time limit ${limit[$test]} s per seed"
  else
    untested+=("$test")
  fi
done

# The other unmutated top-level tests share one build in base_top, and its time is added to each
# of theirs. The build runs alone on every core before the other bases start.
top_seconds=0
if [[ ${untested[0]:-} == top_* ]]; then
  copy "$out/base_top"
  start=$SECONDS
  MAKEFLAGS= make -C "$out/base_top" --no-print-directory -j"$((jobs * row_jobs))" top-build \
    COVERAGE_FLAGS= >"$out/base_top/mutant.top-build.log" 2>&1 || true
  top_seconds=$((SECONDS - start))
fi

# every other test target must pass unmutated first, which also sets its time-out; the bases run
# side by side, so their times are taken under the same load as the mutants
run_base() {
  local test=$1
  local tree=$out/base_$test
  local start verdict
  if [[ $test == top_* ]]; then
    tree=$out/base_top
    start=$SECONDS
    verdict=$(outcome "$tree" "$test" 1800 -o top-build)
    echo "$test $verdict $((SECONDS - start + top_seconds)) $tree"
    return
  fi
  copy "$tree"
  start=$SECONDS
  verdict=$(outcome "$tree" "$test" 1800)
  echo "$test $verdict $((SECONDS - start)) $tree"
}

export -f copy outcome run_base
export out row_jobs top_seconds
bases=""
if ((${#untested[@]})); then
  bases=$(printf '%s\n' "${untested[@]}" | xargs -n 1 -P "$jobs" bash -c 'run_base "$0"')
fi
while read -r test verdict seconds tree; do
  [[ -n $test ]] || continue
  if [[ $verdict != pass ]]; then
    echo "mutants: test $test does not pass unmutated ($verdict), see $tree/mutant.$test.log"
    exit 1
  fi
  limit[$test]=$((3 * seconds + 60))
done <<<"$bases"
for test in $(printf '%s\n' "${rows[@]}" | cut -f8 | sort -u); do
  if [[ -z ${limit[$test]:-} ]]; then
    echo "mutants: test $test has no unmutated run"
    exit 1
  fi
done

run_row() {
  local id file line class operator old new test
  IFS=$'\t' read -r id file line class operator old new test <<<"$1"
  local tree=$out/$id
  copy "$tree"
  local current
  current=$(sed -n "${line}p" "$tree/$file" | sed -e 's|//.*$||' -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//')
  if [[ $current != "$old" ]]; then
    echo "$id unapplied"
    return
  fi
  local indent
  indent=$(sed -n "${line}p" "$tree/$file" | sed -E 's/^([[:space:]]*).*/\1/')
  NEW_LINE="$indent$new" awk -v n="$line" 'NR == n { print ENVIRON["NEW_LINE"]; next } { print }' \
    "$tree/$file" >"$tree/$file.mutant"
  mv "$tree/$file.mutant" "$tree/$file"
  echo "$id $(outcome "$tree" "$test" "$2")"
}

export -f run_row
verdicts=$(for row in "${queue[@]}"; do
  test=$(cut -f8 <<<"$row")
  printf '%s\0%s\0' "$row" "${limit[$test]}"
done | xargs -0 -n 2 -P "$jobs" bash -c 'run_row "$0" "$1"')

killed=0
failed=0
printf '%-6s %-28s %-8s %-12s %-12s %s\n' id line class operator test result
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id file line class operator old new test <<<"$row"
  verdict=$(awk -v id="$id" '$1 == id { print $2 }' <<<"$verdicts")
  case $verdict in
    fail)
      result=killed
      killed=$((killed + 1))
      ;;
    pass | timeout)
      result=survived
      [[ $verdict == timeout ]] && result="survived (time-out)"
      if [[ -n ${waived[$id]:-} ]]; then
        result="$result, waived: ${waived[$id]}"
      elif [[ -n ${open_survivor[$id]:-} ]]; then
        result="$result, known issue: ${open_survivor[$id]}"
      else
        failed=1
      fi
      ;;
    build)
      result="does not build"
      failed=1
      ;;
    unapplied)
      result="line changed, cannot apply"
      failed=1
      ;;
    *)
      result="not run"
      failed=1
      ;;
  esac
  printf '%-6s %-28s %-8s %-12s %-12s %s\n' "$id" "$file:$line" "$class" "$operator" "$test" "$result"
done
echo "mutants: $killed of ${#rows[@]} killed"
if ((${#left[@]})); then
  echo "mutants: ${#left[@]} rows outside the $set_name set were not run here: ${left[*]}"
fi
exit "$failed"
