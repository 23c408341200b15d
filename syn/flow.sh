#!/usr/bin/env bash
# usage: flow.sh synth|pnr|netlist out_dir unit file_list [NAME=value ...]
set -euo pipefail

stage=$1
out=$2
unit=$3
list=$4
shift 4

if [[ -z ${FLOW_HOME:-} || ! -f $FLOW_HOME/Makefile ]]; then
  echo "flow: FLOW_HOME does not point at the OpenROAD flow"
  exit 1
fi
if [[ ! -f $list ]]; then
  echo "flow: no file list $list"
  exit 1
fi

# expand the file list into absolute paths
expand() {
  local line
  while read -r line || [[ -n $line ]]; do
    line=${line%%//*}
    line=${line%%#*}
    read -ra words <<<"$line"
    ((${#words[@]} == 0)) && continue
    if [[ ${words[0]} == -f ]]; then
      expand "${words[1]}"
    elif [[ ${words[0]} == *.sv || ${words[0]} == *.v ]]; then
      realpath "${words[0]}"
    else
      echo "flow: cannot use '$line' from $1" >&2
      return 1
    fi
  done <"$1"
}
files=$(expand "$list" | awk '!seen[$0]++' | tr '\n' ' ')

params=""
for pair in "$@"; do
  params+="${pair%%=*} ${pair#*=} "
done

mkdir -p "$out"
out=$(realpath "$out")
config=$(realpath syn/config.mk)
export UGR_UNIT=$unit
export UGR_VERILOG_FILES=$files
export UGR_TOP_PARAMS=$params
# abc inside the Yosys step of the flow hangs when TMPDIR is a long path
export TMPDIR=/tmp

orfs=(make --no-print-directory -f "$FLOW_HOME/Makefile" "DESIGN_CONFIG=$config" "WORK_HOME=$out")
logs=$out/logs/asap7/$unit/base
reports=$out/reports/asap7/$unit/base
results=$out/results/asap7/$unit/base

# the summary lines of a report, which must give the slacks asked for at every corner asked for
report_lines() {
  local corner kind number='-?[0-9]+(\.[0-9]*)?([eE][-+]?[0-9]+)?'
  if [[ ! -s $1 ]]; then
    echo "flow: $2"
    exit 1
  fi
  for corner in $3; do
    for kind in ${4:-setup_slack hold_slack}; do
      if ! grep -qE "^ugr $kind $corner $number\$" "$1"; then
        echo "flow: $1 has no $kind of corner $corner"
        exit 1
      fi
    done
  done
  grep '^ugr ' "$1" | sed 's/^ugr /flow: /'
}

sta() {
  UGR_STA_STAGE=$1 UGR_STA_DESIGN=$2 UGR_STA_SDC=$3 UGR_STA_CORNERS=$4 \
    "${orfs[@]}" RUN_SCRIPT="$(realpath syn/sta.tcl)" RUN_LOG_NAME_STEM="ugr_${1}_sta" run \
    >"$out/ugr_${1}_sta.log" 2>&1
  local report=$reports/ugr_$1_timing.rpt
  report_lines "$report" "timing report $report is missing" "$4"
}

# Paths between the units of a synthesis wrapper are reported by a script of its own
# (UGR_CROSS_SCRIPT), from the same netlist and constraints.
cross() {
  [[ -z ${UGR_CROSS_SCRIPT:-} ]] && return 0
  local script report=$reports/ugr_synth_cross.rpt
  script=$(realpath "$UGR_CROSS_SCRIPT")
  if [[ ! -s $report || ! $report -nt $reports/ugr_synth_timing.rpt || ! $report -nt $script ]]; then
    rm -f "$report"
    UGR_STA_DESIGN=1_synth.odb UGR_STA_SDC=1_synth.sdc \
      "${orfs[@]}" RUN_SCRIPT="$script" RUN_LOG_NAME_STEM=ugr_synth_cross run \
      >"$out/ugr_synth_cross.log" 2>&1 || true
  fi
  report_lines "$report" "crossing report $report is missing, see $out/ugr_synth_cross.log" WC setup_slack
}

# netlist only, for a design whose units are black boxes
if [[ $stage == netlist ]]; then
  echo "flow: netlist of $unit, log in $logs"
  "${orfs[@]}" "$results/1_2_yosys.v" >"$out/synth.log" 2>&1 || {
    tail -20 "$out/synth.log"
    echo "flow: synthesis failed"
    exit 1
  }
  if [[ ! -s $results/1_2_yosys.v ]]; then
    echo "flow: $results/1_2_yosys.v is missing"
    exit 1
  fi
  exit 0
fi

# timing is taken again only when the netlist or the timing scripts have changed
timing=$reports/ugr_synth_timing.rpt
if [[ $stage == synth && -s $timing ]] && "${orfs[@]}" -q synth >/dev/null 2>&1 &&
  [[ $timing -nt $results/1_synth.odb && $timing -nt syn/sta.tcl && $timing -nt syn/constraint.sdc ]]; then
  echo "flow: $unit is up to date"
  report_lines "$timing" "timing report $timing is missing" WC
  cross
  exit 0
fi

echo "flow: synthesis of $unit, log in $logs"
"${orfs[@]}" synth >"$out/synth.log" 2>&1 || {
  tail -20 "$out/synth.log"
  echo "flow: synthesis failed"
  exit 1
}
for file in "$results/1_synth.odb" "$results/1_synth.sdc"; do
  if [[ ! -s $file ]]; then
    echo "flow: $file is missing"
    exit 1
  fi
done
# An assembled netlist has no Yosys report, so its cells are counted by syn/sta.tcl alone.
if [[ -z ${SYNTH_NETLIST_FILES:-} ]]; then
  if [[ ! -s $reports/synth_stat.txt ]]; then
    echo "flow: $reports/synth_stat.txt is missing"
    exit 1
  fi
  # a hierarchical synthesis reports every module, then the totals under its design hierarchy
  first=$(grep -n '^=== design hierarchy ===' "$reports/synth_stat.txt" | cut -d: -f1 || true)
  tail -n +"${first:-1}" "$reports/synth_stat.txt" | grep -E 'Chip area|cells$|fake' |
    sed -E 's/^ +/flow: /'
fi
sta synth 1_synth.odb 1_synth.sdc WC
cross

if [[ $stage == synth ]]; then
  exit 0
fi

echo "flow: place and route of $unit"
"${orfs[@]}" route >"$out/pnr.log" 2>&1 || {
  tail -20 "$out/pnr.log"
  echo "flow: place and route failed"
  exit 1
}
"${orfs[@]}" finish >>"$out/pnr.log" 2>&1 || {
  tail -20 "$out/pnr.log"
  echo "flow: finish failed"
  exit 1
}
for file in "$results/5_route.odb" "$results/6_final.odb" "$reports/5_route_drc.rpt"; do
  if [[ ! -e $file ]]; then
    echo "flow: $file is missing"
    exit 1
  fi
done
sta pnr 6_final.odb 6_final.sdc "WC BC"

failed=0
violations=$(grep 'Number of violations' "$logs/5_2_route.log" | tail -n 1 | sed -nE 's/.*= *([0-9]+).*/\1/p')
echo "flow: ${violations:-unknown number of} router DRC violations"
if [[ -z $violations || $violations != 0 || -s $reports/5_route_drc.rpt ]]; then
  failed=1
fi
if ! grep -qE '^ugr unrouted_nets 0$' "$reports/ugr_pnr_timing.rpt"; then
  echo "flow: not every net is routed"
  failed=1
fi
if grep -qE '^ugr (setup|hold)_slack \S+ -' "$reports/ugr_pnr_timing.rpt"; then
  echo "flow: negative slack"
  failed=1
fi
exit "$failed"
