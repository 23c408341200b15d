#!/usr/bin/env bash
# usage: top.sh out_dir
set -euo pipefail

out=$1
units_dir=$(dirname "$out")
top_list=rtl/ugr_top.f

# Every unit of ugr_top is synthesized on its own, then the netlists are joined under a glue
# netlist of ugr_top, because one Yosys run over the whole design does not fit in 24 GiB.
units=(ugr_reset_sync ugr_regs ugr_intake ugr_track ugr_sbuf ugr_llr ugr_code ugr_out ugr_xor ugr_cal
  ugr_verify ugr_ms ugr_bf ugr_seq)
declare -A unit_vars=(
  [ugr_ms]="SYNTH_HIERARCHICAL=1 ABC_AREA=1"
  [ugr_bf]="SYNTH_HIERARCHICAL=1 ABC_AREA=1"
)

# the unit list against the module types in a list of instances
check_units() {
  local missing extra
  missing=$(comm -23 <(printf '%s\n' "$2" | sort -u) <(printf '%s\n' "${units[@]}" | sort -u))
  extra=$(comm -13 <(printf '%s\n' "$2" | sort -u) <(printf '%s\n' "${units[@]}" | sort -u))
  if [[ -n $missing ]]; then
    echo "flow: $1 instantiates units that are not in the list:" $missing
  fi
  if [[ -n $extra ]]; then
    echo "flow: $1 does not instantiate units of the list:" $extra
  fi
  if [[ -n $missing || -n $extra ]]; then
    exit 1
  fi
}
check_units rtl/ugr_top.sv "$(sed -nE 's/^ *(ugr_[a-z0-9_]+) +(#\(|[a-z][a-z0-9_]* *\().*/\1/p' rtl/ugr_top.sv)"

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
# Every unit must be a black box in the glue, so its cell types are standard cells and the units.
check_units "$glue_netlist" "$(sed -nE 's/^ +([A-Za-z_][A-Za-z0-9_$]*) +[^ ]+ +\($/\1/p' "$glue_netlist" |
  grep -vE '_ASAP7_|^fake')"

SYNTH_NETLIST_FILES="$glue_netlist ${netlists[*]}" syn/flow.sh synth "$out" ugr_top "$top_list"
