#!/usr/bin/env bash
# usage: run.sh out_dir netlist testbench
set -uo pipefail

out=$1
netlist=$2
bench=$3

mkdir -p "$out"
if [[ -z ${FLOW_HOME:-} || ! -d $FLOW_HOME/platforms/asap7/verilog/stdcell ]]; then
  echo "FAIL FLOW_HOME does not point at the OpenROAD flow" | tee "$out/result"
  exit 1
fi
for file in "$netlist" "$bench"; do
  if [[ ! -s $file ]]; then
    echo "FAIL no file $file" | tee "$out/result"
    exit 1
  fi
done

cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
models=()
for file in "$cells"/*RVT*.v "$cells"/empty.v; do
  models+=(-l "$file")
done

if ! iverilog -g2012 -o "$out/sim" -s "$(basename "$bench" .sv)" -f dv/macros/macros.f \
  "${models[@]}" "$netlist" "$bench" >"$out/build.log" 2>&1; then
  echo "FAIL build error, see $out/build.log" | tee "$out/result"
  exit 1
fi

timeout 600 vvp -n "$out/sim" >"$out/run.log" 2>&1
status=$?
if ((status != 0)) || grep -q '^FAIL' "$out/run.log" || ! grep -q '^PASS' "$out/run.log"; then
  echo "FAIL exit $status, see $out/run.log" | tee "$out/result"
  exit 1
fi
grep '^PASS' "$out/run.log" | tee "$out/result"
