#!/usr/bin/env bash
# usage: run.sh [out_dir] [tested_dir]
set -euo pipefail

cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
known=dv/mutants/known_survivors.tsv
out=${1:-build/mutants}
tested=${2:-}
jobs=${MUTANT_JOBS:-$(nproc)}

if [[ ! -f $table ]]; then
  echo "mutants: $table is missing"
  exit 1
fi
mapfile -t all_rows < <(awk -F'\t' '!/^#/ && $1 != "id" && NF' "$table")
if ((${#all_rows[@]} == 0)); then
  echo "mutants: $table has no rows"
  exit 1
fi
for row in "${all_rows[@]}"; do
  IFS=$'\t' read -r id file line class operator old new test seed extra <<<"$row"
  if [[ ! $id =~ ^M[0-9]+$ || ! $line =~ ^[0-9]+$ || -z $test || ! $seed =~ ^[0-9]+$ || -n $extra ]]; then
    echo "mutants: cannot parse this row of $table: $row"
    exit 1
  fi
done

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
# equivalent mutants past the two waivers, reported without failing the run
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
out=$(cd "$out" && pwd)

# Every tree compiles through one ccache, so a mutant recompiles only the files of Verilator's
# output that its change reaches. The cache lives beside the output folder and outlasts it.
if ! command -v ccache >/dev/null; then
  echo "mutants: ccache is not on PATH"
  exit 1
fi
export CCACHE_DIR=${MUTANT_CCACHE_DIR:-$(dirname "$out")/ccache}
mkdir -p "$CCACHE_DIR"
export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime

# A tree holds only what the builds read, hard-linked. The mutated file is replaced, never
# written in place, so the work tree stays as it is.
copy() {
  mkdir -p "$1"
  if ! cp -al rtl dv Makefile "$1"/ 2>/dev/null; then
    rm -rf "$1"
    mkdir -p "$1"
    cp -a rtl dv Makefile "$1"/
  fi
}

# Mutant builds skip coverage. A unit bench compiles at -O0, with its C++ split into files of
# about 2,000 statements. The top-level bench compiles at -O1, because its seeds run seven times
# longer at -O0, and keeps Verilator's split of 20,000: a fault that removes a signal changes the
# model's header, which every file reads, and then each extra file costs about a second for
# reading the 100 MB precompiled header. Each tree compiles one file at a time and keeps its own
# cache log. MAKEFLAGS is cleared so that the overrides of the calling make do not reach the tree.
# STOP_AT_FAILURE ends a run at its first error, which decides the mutant as well as the whole run.
mutant_make() {
  local tree=$1 test=$2
  shift 2
  local opt=-O0 split=2000
  if [[ $test == top_* ]]; then
    opt=${MUTANT_TOP_OPT:--O1}
    split=${MUTANT_TOP_SPLIT:-}
  fi
  MAKEFLAGS= SIM_OPT=$opt SIM_SPLIT=$split BUILD_JOBS=1 CCACHE_STATSLOG=$tree/ccache.log \
    STOP_AT_FAILURE=1 make -C "$tree" --no-print-directory "$@" COVERAGE_FLAGS=
}

# Verdict of each listed seed of a test in a tree: pass, fail, build, timeout or error. The wall
# clock limit only backs up the cycle watchdog of the testbench, and its time-out is no kill.
# The bench target exits 1 on every failing seed, so its status decides only a seed that passed.
outcome() {
  local tree=$1 test=$2 seeds=$3 timeout=$4
  shift 4
  local status=0 seed result
  mutant_make "$tree" "$test" -j1 "$@" "test-bench-$test" "${test}_SEEDS=$seeds" \
    "${test}_TIMEOUT=$timeout" >"$tree/mutant.$test.log" 2>&1 || status=1
  for seed in $seeds; do
    result=$(head -n 1 "$tree/build/test/$test/$seed/result" 2>/dev/null || true)
    if [[ -z $result ]] || { [[ $result == PASS ]] && ((status)); }; then
      echo "$seed error"
    elif [[ $result == PASS ]]; then
      echo "$seed pass"
    elif [[ $result == *"build error"* ]]; then
      echo "$seed build"
    elif [[ $result == *time-out* ]]; then
      echo "$seed timeout"
    elif [[ $result == FAIL* ]]; then
      echo "$seed fail"
    else
      echo "$seed error"
    fi
  done
}

# longest run of a seed in seconds
seed_time() {
  awk '$1 == "run" { printf "%d\n", $2 + 1; found = 1 } END { exit !found }' "$1/time" 2>/dev/null
}

# tests of the top-level build first, because their builds are the longest
mapfile -t tests < <(printf '%s\n' "${rows[@]}" | cut -f8 | sort -u |
  awk '{ print (/^top_/ ? 0 : 1) "\t" $0 }' | sort -s -t$'\t' -k1,1n | cut -f2)
mapfile -t queue < <(for test in "${tests[@]}"; do
  printf '%s\n' "${rows[@]}" | awk -F'\t' -v test="$test" '$8 == test'
done)
declare -A test_seeds=()
for test in "${tests[@]}"; do
  test_seeds[$test]=$(printf '%s\n' "${rows[@]}" | awk -F'\t' -v test="$test" '$8 == test { print $9 }' |
    sort -un | tr '\n' ' ')
done

# A top-level test whose seeds all passed in the last make test, with nothing in rtl/ or dv/
# changed since, needs no unmutated run of its own, and its longest seed there sets the time
# limit. The limit is wide, because that run carried coverage at -Os.
tested_time() {
  local test=$1 seed longest=0 seconds
  [[ $test == top_* && -n $tested && -f $tested/summary.txt ]] || return 1
  [[ -z $(find rtl dv -type f -newer "$tested/summary.txt" -not -path '*/__pycache__/*' \
    -print -quit) ]] || return 1
  for seed in ${test_seeds[$test]}; do
    [[ $(head -n 1 "$tested/$test/$seed/result" 2>/dev/null) == PASS ]] || return 1
    seconds=$(seed_time "$tested/$test/$seed") || return 1
    ((seconds > longest)) && longest=$seconds
  done
  echo "$longest"
}

declare -A limit=()
untested=()
for test in "${tests[@]}"; do
  if seconds=$(tested_time "$test"); then
    limit[$test]=$((10 * seconds + 900))
    echo "mutants: $test passed in $tested, time limit ${limit[$test]} s"
  else
    untested+=("$test")
  fi
done

# The unmutated builds fill the cache before any mutant is built. The top-level tests share one
# build in base_top, which runs alone on every core first.
if [[ ${tests[0]} == top_* ]]; then
  copy "$out/base_top"
  start=$SECONDS
  if ! mutant_make "$out/base_top" top_build -j"$jobs" top-build \
    >"$out/base_top/mutant.top-build.log" 2>&1 ||
    [[ $(head -n 1 "$out/base_top/build/top/status" 2>/dev/null) != PASS ]]; then
    echo "mutants: the unmutated top-level bench does not build, see $out/base_top/build/top/build.log"
    exit 1
  fi
  echo "mutants: top-level build $((SECONDS - start)) s"
fi

# Every unit bench builds and runs the seeds of its rows unmutated, and so does every top-level
# test that make test has not just passed. The limit is wide, because a hung mutant runs until
# the cycle watchdog of its testbench fires, far later than the unmutated seed ends.
run_base() {
  local test=$1 tree=$out/base_$1 flags=()
  if [[ $test == top_* ]]; then
    tree=$out/base_top
    flags=(-o top-build)
  else
    copy "$tree"
  fi
  outcome "$tree" "$test" "$2" 1800 "${flags[@]}" | while read -r seed verdict; do
    echo "$test $seed $verdict $(seed_time "$tree/build/test/$test/$seed" || echo 0) $tree"
  done
}

export -f copy mutant_make outcome seed_time run_base
export out
bases=""
if ((${#untested[@]})); then
  bases=$(for test in "${untested[@]}"; do printf '%s\0%s\0' "$test" "${test_seeds[$test]}"; done |
    xargs -0 -n 2 -P "$jobs" bash -c 'run_base "$0" "$1"')
fi
while read -r test seed verdict seconds tree; do
  [[ -n $test ]] || continue
  if [[ $verdict != pass ]]; then
    echo "mutants: seed $seed of $test does not pass unmutated ($verdict), see $tree/mutant.$test.log"
    exit 1
  fi
  seconds=$((10 * seconds + 600))
  ((seconds > ${limit[$test]:-0})) && limit[$test]=$seconds
done <<<"$bases"
for test in "${tests[@]}"; do
  if [[ -z ${limit[$test]:-} ]]; then
    echo "mutants: test $test has no unmutated run"
    exit 1
  fi
done

# The row runs its own seed only. A unit tree reuses the data that the unmutated run of its bench
# generated.
run_row() {
  local id file line class operator old new test seed
  IFS=$'\t' read -r id file line class operator old new test seed <<<"$1"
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
  if [[ -d $out/base_$test/build/gen ]]; then
    mkdir -p "$tree/build"
    cp -al "$out/base_$test/build/gen" "$tree/build/gen"
  fi
  local verdict TIMEFORMAT='%R %U %S'
  { time verdict=$(outcome "$tree" "$test" "$seed" "$2" | awk '{ print $2 }'); } 2>"$tree/mutant.time"

  # a tree's objects take 150 to 300 MB, so only its logs are kept
  rm -rf "$tree"/build/top/obj "$tree"/build/test/*/obj
  echo "$id $verdict"
}

export -f run_row
verdicts=$(for row in "${queue[@]}"; do
  test=$(cut -f8 <<<"$row")
  printf '%s\0%s\0' "$row" "${limit[$test]}"
done | xargs -0 -n 2 -P "$jobs" bash -c 'run_row "$0" "$1"')

# compiles of a tree served by the cache, out of all
cache_use() {
  CCACHE_STATSLOG=$1/ccache.log ccache --print-log-stats 2>/dev/null | awk '
    $1 ~ /^(direct|preprocessed)_cache_hit$/ { hit += $2 }
    $1 == "cache_miss" { miss += $2 }
    END { printf "%d/%d\n", hit, hit + miss }'
}

killed=0
failed=0
printf '%-6s %-28s %-8s %-12s %-18s %-4s %-8s %-7s %s\n' id line class operator test seed cached seconds result
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id file line class operator old new test seed <<<"$row"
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
  cached=$(cache_use "$out/$id")
  seconds=$(awk '{ printf "%d", $1 }' "$out/$id/mutant.time" 2>/dev/null || true)
  printf '%-6s %-28s %-8s %-12s %-18s %-4s %-8s %-7s %s\n' "$id" "$file:$line" "$class" "$operator" \
    "$test" "$seed" "$cached" "${seconds:--}" "$result"
done
echo "mutants: $killed of ${#rows[@]} killed"
if ((${#left[@]})); then
  echo "mutants: ${#left[@]} rows outside the $set_name set were not run here: ${left[*]}"
fi
exit "$failed"
