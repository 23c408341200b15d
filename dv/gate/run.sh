#!/usr/bin/env bash
# usage: run.sh out_dir unit netlist file_list top "verilator flags" "waived warnings" "plusargs" cycles
set -uo pipefail

out=$1
unit=$2
netlist=$3
list=$4
top=$5
flags=$6
waived=$7
plusargs=$8
cycles=$9

mkdir -p "$out"
out=$(realpath "$out")
replay=$out/$(basename "$netlist" .v)
mkdir -p "$replay"
rm -f "$replay/result"

fail() {
  echo "FAIL $unit $*" | tee "$replay/result"
  exit 1
}

# tools and inputs
for tool in iverilog vvp verilator python3; do
  command -v "$tool" >/dev/null || fail "no $tool on PATH"
done
if [[ -z ${FLOW_HOME:-} || ! -d $FLOW_HOME/platforms/asap7/verilog/stdcell ]]; then
  fail "FLOW_HOME does not point at the OpenROAD flow"
fi
[[ -s $netlist ]] || fail "no netlist $netlist"
[[ -n $top && -f $list ]] || fail "no testbench for the unit (top '$top', file list '$list')"
[[ $cycles =~ ^[0-9]+$ ]] || fail "cycle count '$cycles' is not a number"

# recorder and replay bench from the netlist ports
python3 dv/gate/gen_gate.py "$unit" "$netlist" "$replay/gen" >"$replay/gen.log" 2>&1 ||
  fail "port list not read, see $replay/gen.log"

# rtl run of the unit testbench with the recorder bound in
vectors=$replay/vectors.txt
rm -f "$vectors"
printf -- '-f %s\n%s\n' "$list" "$replay/gen/ugr_gate_rec.sv" >"$replay/rtl.f"
dv/scripts/sim.sh "$replay/rtl" "$replay/rtl.f" "$top" 600 "$flags" "$waived" \
  "$plusargs +gate_vectors=$vectors" 1
rtl_result=$(cat "$replay/rtl/1/result" 2>/dev/null)
[[ $rtl_result == PASS ]] || fail "rtl run: ${rtl_result:-no result}, see $replay/rtl"
[[ -s $vectors ]] || fail "rtl run wrote no vectors"

# netlist replay
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
models=()
for file in "$cells"/*RVT*.v "$cells"/empty.v; do
  models+=(-l "$file")
done
if ! iverilog -g2012 -o "$replay/sim" -s tb_gate_replay -f dv/macros/macros.f "${models[@]}" \
  "$netlist" "$replay/gen/tb_gate_replay.sv" >"$replay/build.log" 2>&1; then
  fail "netlist build error, see $replay/build.log"
fi

# The first window starts at cycle 0. A later reset starts a window of its own from unknown flop
# values, because the netlist cannot be brought to the rtl state of that cycle. With a cycle count
# of 0 the first window is the whole run, and the run from each later reset to the next one is
# replayed again from unknown values.
resets=$(awk 'NR > 1 && $1 == "0" && previous == "1" { print NR - 1 } { previous = $1 }' "$vectors")
windows=("0:$cycles")
if ((cycles == 0)); then
  previous=""
  for first in $resets; do
    [[ -n $previous ]] && windows+=("$previous:$((first - previous))")
    previous=$first
  done
  [[ -n $previous ]] && windows+=("$previous:0")
else
  end=$cycles
  for first in $resets; do
    if ((first >= end)); then
      windows+=("$first:$cycles")
      end=$((first + cycles))
    fi
  done
fi

rm -f "$replay"/run_*.log "$replay"/time*
failed=()
for window in "${windows[@]}"; do
  first=${window%:*}
  length=${window#*:}
  log=$replay/run_$first.log
  TIMEFORMAT=%R
  { time timeout "${GATE_TIMEOUT:-3600}" vvp -n "$replay/sim" "+gate_vectors=$vectors" \
    "+gate_first=$first" "+gate_cycles=$length" >"$log" 2>&1; } 2>"$replay/time_$first"
  status=$?
  if ((status == 124)); then
    failed+=("$first (time-out)")
  elif ((status != 0)) || grep -q 'FAIL' "$log" || ! grep -q '^PASS' "$log"; then
    failed+=("$first")
  fi

  # replay speed
  sed -nE 's/^(PASS|FAIL) \S+ cycles ([0-9]+) to ([0-9]+),.*/\2 \3/p' "$log" |
    awk -v seconds="$(tail -n 1 "$replay/time_$first")" '{ cycles = $2 - $1 + 1
      printf "window %d to %d, %d cycles in %.0f s, %.1f cycles/s\n", $1, $2, cycles, seconds,
        cycles / (seconds > 0 ? seconds : 1) }' >>"$replay/time"
done
((${#failed[@]} == 0)) || fail "replay from cycle ${failed[*]}, see $replay/run_<cycle>.log"

# An output that no window compared is listed, because its valid output was never asserted.
grep -h '^PASS' "$replay"/run_*.log | tee "$replay/result"
awk '$1 == "output" && $3 == "compared" {
    if (!($2 in count)) names[++outputs] = $2
    count[$2] += $4
  }
  END {
    for (position = 1; position <= outputs; position++) {
      if (count[names[position]] > 0) compared++
      else missing = missing " " names[position]
    }
    printf "compared %d of %d outputs%s\n", compared, outputs, missing == "" ? "" : ", never compared:" missing
  }' "$replay"/run_*.log | tee -a "$replay/result"
cat "$replay/time"
