#!/usr/bin/env bash
# usage: lint.sh build:top[:NAME=value,...] ...
set -euo pipefail

failed=0
runs=("$@")
waivers=rtl/lint/verilator.vlt
slang_waivers=()
if [[ -f rtl/lint/slang.f ]]; then
  slang_waivers=(-f rtl/lint/slang.f)
fi

# every shipped build is linted, by default with the top named after its list
for list in rtl/*.f; do
  build=$(basename "$list" .f)
  [[ $build == *_chk ]] && continue
  covered=0
  for run in "${runs[@]}"; do
    [[ ${run%%:*} == "$build" ]] && covered=1
  done
  if ((!covered)); then
    runs+=("$build:$build")
  fi
done

if ((${#runs[@]} == 0)); then
  echo "lint: no build to lint"
  exit 1
fi

# each run is linted by verilator and slang in its own job, the logs printed in run order
jobs=${LINT_JOBS:-$(nproc)}
logs=$(mktemp -d)
trap 'rm -rf "$logs"' EXIT

lint_run() {
  local index=$1 run=$2 build top params
  IFS=: read -r build top params <<<"$run"
  local lists=(-f "rtl/$build.f")
  if [[ -f rtl/${build}_chk.f ]]; then
    lists+=(-f "rtl/${build}_chk.f")
  fi
  lists+=(-f dv/macros/macros.f)
  local overrides=() slang_overrides=() pairs pair
  if [[ -n ${params:-} ]]; then
    IFS=, read -ra pairs <<<"$params"
    for pair in "${pairs[@]}"; do
      overrides+=("-G$pair")
      slang_overrides+=(-G "$pair")
    done
  fi
  local status=0
  {
    echo "lint: verilator $build $top ${params:-}"
    verilator --lint-only -Wall "$waivers" "${lists[@]}" --top-module "$top" "${overrides[@]}" ||
      status=1
    echo "lint: slang $build $top ${params:-}"
    slang -q -Wextra -Werror "${slang_waivers[@]}" "${lists[@]}" --top "$top" \
      "${slang_overrides[@]}" || status=1
  } >"$logs/$index.log" 2>&1 </dev/null
  echo "$status" >"$logs/$index.status"
}

export -f lint_run
export waivers logs
export slang_waivers_text="${slang_waivers[*]}"

for index in "${!runs[@]}"; do
  printf '%s\n%s\n' "$index" "${runs[$index]}"
done | xargs -d '\n' -n 2 -P "$jobs" bash -c \
  'read -ra slang_waivers <<<"$slang_waivers_text"; lint_run "$0" "$1"'

for index in "${!runs[@]}"; do
  cat "$logs/$index.log" 2>/dev/null || echo "lint: no log of ${runs[$index]}"
  if [[ $(cat "$logs/$index.status" 2>/dev/null) != 0 ]]; then
    failed=1
  fi
done

echo "lint: verible-verilog-format --verify"
mapfile -t sources < <(find rtl dv -name '*.sv' | sort)
if ((${#sources[@]} == 0)); then
  echo "lint: no source to check"
  exit 1
fi
unformatted=$(printf '%s\0' "${sources[@]}" | xargs -0 -n 8 -P "$jobs" sh -c '
  for source in "$@"; do
    verible-verilog-format --verify "$source" >/dev/null 2>&1 || echo "$source"
  done' sh)
for source in $unformatted; do
  echo "lint: $source is not formatted"
  failed=1
done

# every row of the mutant table still finds its old text on its line, the test that make mutants
# applies, so that a moved line fails here rather than an hour into the mutant run
echo "lint: mutant table lines"
table=dv/mutants/mutants.tsv
if [[ ! -f $table ]]; then
  echo "lint: no $table"
  failed=1
else
  while IFS=$'\t' read -r id file line _ _ old _; do
    [[ $id == M* ]] || continue
    current=$(sed -n "${line}p" "$file" 2>/dev/null |
      sed -e 's|//.*$||' -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//')
    if [[ $current != "$old" ]]; then
      echo "lint: mutant $id: $file line $line no longer reads as the row's old text"
      failed=1
    fi
  done < <(grep -v '^#' "$table")
fi

if ((failed)); then
  echo "lint: FAILED"
  exit 1
fi
echo "lint: passed"
