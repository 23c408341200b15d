#!/usr/bin/env bash
# usage: style_equiv.sh [unit ...]
set -uo pipefail

base=8dacb1e
out=build/style_equiv
units=("$@")
if ((${#units[@]} == 0)); then
  units=(code verify bf_dec ms_load ms_phase1 out)
fi
export TMPDIR=/tmp

if ! command -v eqy >/dev/null; then
  echo "style_equiv: eqy not found"
  exit 1
fi

# the old versions, read by the gold side of each proof
mkdir -p "$out/old"
for module in ugr_code ugr_code_compile ugr_code_layers ugr_code_lists ugr_verify ugr_verify_crc \
  ugr_verify_stats ugr_verify_syndrome ugr_bf_dec ugr_ms_load ugr_ms_phase1 ugr_out; do
  if ! git show "$base:rtl/$module.sv" >"$out/old/$module.sv"; then
    echo "style_equiv: rtl/$module.sv not found at $base"
    exit 1
  fi
done

failed=0
for unit in "${units[@]}"; do
  config=dv/formal/style_$unit.eqy
  dir=$out/$unit
  if [[ ! -f $config ]]; then
    echo "$unit: FAIL, no $config"
    failed=1
    continue
  fi
  timeout "${STYLE_EQUIV_TIMEOUT:-1800}" eqy -j "${STYLE_EQUIV_JOBS:-2}" -f -d "$dir" "$config" \
    >"$out/$unit.log" 2>&1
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
    echo "$unit: FAIL, time-out, see $out/$unit.log"
    failed=1
  elif ((status != 0)) || ! grep -q 'Successfully proved designs equivalent' "$out/$unit.log"; then
    echo "$unit: FAIL, see $out/$unit.log"
    failed=1
  else
    echo "$unit: PASS"
  fi
done
exit "$failed"
