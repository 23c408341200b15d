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

for run in "${runs[@]}"; do
  IFS=: read -r build top params <<<"$run"
  lists=(-f "rtl/$build.f")
  if [[ -f rtl/${build}_chk.f ]]; then
    lists+=(-f "rtl/${build}_chk.f")
  fi
  lists+=(-f dv/macros/macros.f)
  overrides=()
  if [[ -n ${params:-} ]]; then
    IFS=, read -ra pairs <<<"$params"
    for pair in "${pairs[@]}"; do
      overrides+=("-G$pair")
    done
  fi

  echo "lint: verilator $build $top ${params:-}"
  if ! verilator --lint-only -Wall "$waivers" "${lists[@]}" --top-module "$top" "${overrides[@]}"; then
    failed=1
  fi

  echo "lint: slang $build $top ${params:-}"
  slang_overrides=()
  for override in "${overrides[@]}"; do
    slang_overrides+=(-G "${override#-G}")
  done
  if ! slang -q -Wextra -Werror "${slang_waivers[@]}" "${lists[@]}" --top "$top" "${slang_overrides[@]}"; then
    failed=1
  fi
done

echo "lint: verible-verilog-format --verify"
mapfile -t sources < <(find rtl dv -name '*.sv' | sort)
if ((${#sources[@]} == 0)); then
  echo "lint: no source to check"
  exit 1
fi
for source in "${sources[@]}"; do
  if ! verible-verilog-format --verify "$source" >/dev/null 2>&1; then
    echo "lint: $source is not formatted"
    failed=1
  fi
done

if ((failed)); then
  echo "lint: FAILED"
  exit 1
fi
echo "lint: passed"
