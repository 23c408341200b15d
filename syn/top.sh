#!/usr/bin/env bash
# usage: top.sh out_dir
set -euo pipefail

out=$1
units_dir=$(dirname "$out")
top_list=rtl/ugr_top.f

# Every unit of ugr_top is synthesized on its own, then the netlists are joined under a glue
# netlist of ugr_top, because one Yosys run over the whole design does not fit in 24 GiB.
units=(ugr_reset_sync ugr_regs ugr_intake ugr_seq ugr_track ugr_ms ugr_sbuf ugr_llr ugr_code ugr_bf
  ugr_verify ugr_out)
declare -A unit_vars=([ugr_ms]="SYNTH_HIERARCHICAL=1 ABC_AREA=1")

# units, one after the other to bound memory
netlists=()
for unit in "${units[@]}"; do
  list=rtl/$unit.f
  [[ -f $list ]] || list=$top_list
  env ${unit_vars[$unit]:-} syn/flow.sh synth "$units_dir/$unit" "$unit" "$list"
  netlists+=("$(realpath "$units_dir/$unit/results/asap7/$unit/base/1_2_yosys.v")")
done

# glue
glue=$out/glue
SYNTH_BLACKBOXES="${units[*]}" syn/flow.sh netlist "$glue" ugr_top "$top_list"

# Slang passes every parameter of a black box onto its instance, and the Verilog reader of
# OpenROAD rejects parameter values, so they are dropped (the unit netlists have none).
glue_netlist=$(realpath "$glue")/ugr_top_glue.v
awk '
  /^ +[A-Za-z_][A-Za-z0-9_$]* #\($/ { type = $1; skip = 1; next }
  skip && /^ +\) / { sub(/^ +\) /, "  " type " "); skip = 0; print; next }
  !skip { print }
' "$glue/results/asap7/ugr_top/base/1_2_yosys.v" >"$glue_netlist"
if grep -q '#(' "$glue_netlist"; then
  echo "flow: parameter values are left in $glue_netlist"
  exit 1
fi

# The flow keeps the first of two modules with the same name and drops the other without a word.
duplicates=$(grep -hE '^ *module ' "$glue_netlist" "${netlists[@]}" | awk '{print $2}' |
  sed 's/(.*//' | sort | uniq -d)
if [[ -n $duplicates ]]; then
  echo "flow: module names occur in more than one netlist:" $duplicates
  exit 1
fi
for unit in "${units[@]}"; do
  if ! grep -qE "^ *$unit " "$glue_netlist"; then
    echo "flow: the glue netlist does not instantiate $unit"
    exit 1
  fi
done

SYNTH_NETLIST_FILES="$glue_netlist ${netlists[*]}" syn/flow.sh synth "$out" ugr_top "$top_list"
