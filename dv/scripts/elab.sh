#!/usr/bin/env bash
# usage: elab.sh out_dir file_list top[:NAME=value,...] ...
set -euo pipefail

out=$1
list=$2
shift 2

if [[ ! -f $list ]]; then
  echo "elab: no file list $list"
  exit 1
fi
if (($# == 0)); then
  echo "elab: no top given"
  exit 1
fi

mkdir -p "$out"
# abc inside Yosys hangs when TMPDIR is a long path
export TMPDIR=/tmp

# the platform macros stay black boxes
blackboxes=()
for model in dv/macros/fake*.sv; do
  blackboxes+=(--blackboxed-module "$(basename "$model" .sv)")
done

failed=0
for run in "$@"; do
  IFS=: read -r top params <<<"$run"
  overrides=()
  if [[ -n ${params:-} ]]; then
    IFS=, read -ra pairs <<<"$params"
    for pair in "${pairs[@]}"; do
      overrides+=(-G "$pair")
    done
  fi
  name=$top${params:+_${params//[=,]/_}}
  log=$out/$name.log

  script="read_slang --ignore-assertions --top $top ${overrides[*]} -f $list -f dv/macros/macros.f ${blackboxes[*]}
hierarchy -check -top $top
proc
write_rtlil $out/$name.il
check -assert
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH_* t:\$_SR_*
stat"
  if ! yosys -q -l "$log" -p "$script" </dev/null >/dev/null 2>&1; then
    echo "elab: $name FAILED, see $log"
    grep -E 'ERROR|Warning' "$log" | head -20 || true
    failed=1
    continue
  fi

  # read_slang ties an undriven variable to x through a buffer
  undriven=$(awk '
    $1 == "cell" { buffer = ($2 == "$buf"); tied = 0 }
    buffer && $1 == "connect" && $2 == "\\A" {
      for (i = 3; i <= NF; i++) if ($i ~ /^[0-9]+\047[01xz]*x[01xz]*$/) tied = 1
    }
    buffer && $1 == "connect" && $2 == "\\Y" && tied { print $3, $4, $5 }
    $1 == "end" { buffer = 0 }
  ' "$out/$name.il")
  if [[ -n $undriven ]]; then
    echo "elab: $name FAILED, undriven:"
    echo "$undriven" | sed 's/^/  /'
    failed=1
    continue
  fi
  echo "elab: $name passed"
done

exit "$failed"
