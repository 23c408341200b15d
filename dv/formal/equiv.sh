#!/usr/bin/env bash
# usage: equiv.sh name ...
# Runs dv/formal/<name>.eqy, or dv/formal/equiv_<name>.eqy when there is no such file
# (style_out runs dv/formal/style_out.eqy). Each config names the commit of its gold side in a
# line "# base: <commit>", and reads the old files from build/equiv/<commit>/rtl/.
set -uo pipefail

out=build/equiv
# abc inside Yosys hangs when TMPDIR is a long path
export TMPDIR=/tmp

if ! command -v eqy >/dev/null; then
  echo "equiv: eqy not found"
  exit 1
fi
if (($# == 0)); then
  echo "equiv: no proof named"
  exit 1
fi

failed=0
for name in "$@"; do
  config=dv/formal/$name.eqy
  [[ -f $config ]] || config=dv/formal/equiv_$name.eqy
  if [[ ! -f $config ]]; then
    echo "$name: FAIL, no dv/formal/$name.eqy or $config"
    failed=1
    continue
  fi
  base=$(sed -n 's/^# base: *\([0-9a-f]*\) *$/\1/p' "$config")
  if [[ -z $base ]]; then
    echo "$name: FAIL, $config names no base commit"
    failed=1
    continue
  fi
  if [[ ! -d $out/$base/rtl ]]; then
    mkdir -p "$out/$base"
    if ! git archive "$base" rtl | tar -x -C "$out/$base"; then
      echo "$name: FAIL, rtl/ not found at $base"
      failed=1
      continue
    fi
  fi

  dir=$out/$name
  timeout "${EQUIV_TIMEOUT:-1800}" eqy -j "${EQUIV_JOBS:-2}" -f -d "$dir" "$config" \
    >"$out/$name.log" 2>&1
  status=$?

  # partitions per module, and those that no strategy proved
  if [[ -f $dir/partition.list ]]; then
    while read -r module partition _; do
      if grep -qx PASS "$dir"/strategies/"$partition"/*/status 2>/dev/null; then
        echo "$module proved"
      else
        echo "$module open $partition"
      fi
    done <"$dir/partition.list" | sort | awk '
      $2 == "proved" { proved[$1]++; seen[$1] = 1 }
      $2 == "open" { open[$1]++; seen[$1] = 1; names[$1] = names[$1] " " $3 }
      END {
        for (m in seen) {
          printf "  %s: %d of %d partitions proved%s\n", m, proved[m], proved[m] + open[m],
            open[m] ? ", open:" names[m] : ""
        }
      }' | sort
  fi

  if ((status == 124)); then
    echo "$name: FAIL, time-out, see $out/$name.log"
    failed=1
  elif ((status != 0)) || ! grep -q 'Successfully proved designs equivalent' "$out/$name.log"; then
    echo "$name: FAIL, see $out/$name.log"
    failed=1
  else
    echo "$name: PASS"
  fi
done
exit "$failed"
