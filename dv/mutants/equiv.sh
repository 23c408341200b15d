#!/usr/bin/env bash
# usage: equiv.sh out_dir id...
# Proves with eqy that each mutant of dv/mutants/mutants.tsv is equivalent to the unmutated unit.
# The unit is the file list rtl/<unit>.f of the mutated file's module. Fails unless every proof
# passes.
set -uo pipefail

out=${1:?usage: equiv.sh out_dir id...}
shift
table=dv/mutants/mutants.tsv
# abc inside Yosys hangs when TMPDIR is a long path
export TMPDIR=/tmp

if ! command -v eqy >/dev/null; then
  echo "equiv: eqy not found"
  exit 1
fi
if (($# == 0)); then
  echo "equiv: no mutant named"
  exit 1
fi

# absolute paths of a file list, nested lists expanded
expand() {
  local line words
  while read -r line || [[ -n $line ]]; do
    line=${line%%//*}
    read -ra words <<<"$line"
    ((${#words[@]} == 0)) && continue
    if [[ ${words[0]} == -f ]]; then
      expand "${words[1]}"
    elif [[ ${words[0]} == -v ]]; then
      echo "${words[1]}"
    else
      echo "${words[0]}"
    fi
  done <"$1"
}

failed=0
for id in "$@"; do
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [[ -z $row ]]; then
    echo "$id: FAIL, no row in $table"
    failed=1
    continue
  fi
  IFS=$'\t' read -r _ file line _ _ old new _ <<<"$row"
  unit=$(basename "$file" .sv)
  list=rtl/$unit.f
  while [[ ! -f $list && $unit == *_* ]]; do
    unit=${unit%_*}
    list=rtl/$unit.f
  done
  if [[ ! -f $list ]]; then
    echo "$id: FAIL, no file list for $file"
    failed=1
    continue
  fi

  dir=$out/$id
  rm -rf "$dir"
  mkdir -p "$dir/gate"
  current=$(sed -n "${line}p" "$file" | sed -e 's|//.*$||' -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//')
  if [[ $current != "$old" ]]; then
    echo "$id: FAIL, $file:$line no longer holds the old text"
    failed=1
    continue
  fi
  indent=$(sed -n "${line}p" "$file" | sed -E 's/^([[:space:]]*).*/\1/')
  NEW_LINE="$indent$new" awk -v n="$line" 'NR == n { print ENVIRON["NEW_LINE"]; next } { print }' \
    "$file" >"$dir/gate/$(basename "$file")"

  # the macro models only stand in for the platform macros, which are black boxes below
  gold_files=$({
    expand "$list"
    expand dv/macros/macros.f
  } | awk '!seen[$0]++' | xargs realpath | tr '\n' ' ')
  gate_files=$(for source in $gold_files; do
    if [[ $source == "$(realpath "$file")" ]]; then
      realpath "$dir/gate/$(basename "$file")"
    else
      echo "$source"
    fi
  done | tr '\n' ' ')

  # The proof is of the mutated module alone, which is enough for the unit around it. Flops are
  # matched by name, so each partition is proved with the state as free inputs. The submodules
  # that the mutant leaves alone are black boxes, to keep thousands of ram bits out.
  # Equal expressions are not merged, because gold and gate could keep different ones and each
  # would then be cut at the other.
  module=$(sed -n 's/^module \([a-z_0-9]*\).*/\1/p' "$file" | head -n 1)
  others=$(for source in $gold_files; do
    sed -n 's/^module \([a-z_0-9]*\).*/\1/p' "$source"
  done | grep -v -x -e "$module" | sed 's/.*/& &$*/' | tr '\n' ' ')
  for side in gold gate; do
    files=$gold_files
    [[ $side == gate ]] && files=$gate_files
    cat <<EOF
[$side]
read_slang --keep-hierarchy --top $module $files
hierarchy -top $module
${others:+blackbox $others}
proc
opt_clean
memory_map
opt_clean
async2sync

EOF
  done >"$dir/$id.eqy"
  cat >>"$dir/$id.eqy" <<EOF
[strategy sat]
use sat
depth 2
EOF

  if timeout "${EQUIV_TIMEOUT:-1800}" eqy -j "${EQUIV_JOBS:-4}" -f -d "$dir/work" "$dir/$id.eqy" >"$dir/eqy.log" 2>&1 &&
    grep -q 'Successfully proved designs equivalent' "$dir/eqy.log"; then
    echo "$id: PASS, eqy proves $file:$line equivalent"
  else
    echo "$id: FAIL, see $dir/eqy.log"
    failed=1
  fi
done
exit "$failed"
