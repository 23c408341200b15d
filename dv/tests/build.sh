#!/usr/bin/env bash
# usage: build.sh out_dir file_list top_module
# Builds one simulation binary and writes out_dir/status (PASS or a FAIL line).
set -uo pipefail

out=$1
list=$2
top=$3

mkdir -p "$out"

# a passing build with the same settings and no newer source is kept
settings="$list $top ${COVERAGE_FLAGS:-} ${SIM_OPT:-}"
if [[ $(head -n 1 "$out/status" 2>/dev/null) == PASS && -x $out/obj/sim &&
  $(cat "$out/settings" 2>/dev/null) == "$settings" &&
  -z $(find rtl dv -type f -newer "$out/status" -not -path '*/__pycache__/*' -print -quit) ]]; then
  exit 0
fi

rm -f "$out/status"
echo "$settings" >"$out/settings"
# shellcheck disable=SC2086
if dv/scripts/verilate.sh "$out/obj" "$top" --assert --x-assign unique --x-initial unique \
  --timescale 1ns/1ps ${COVERAGE_FLAGS:-} rtl/lint/verilator.vlt -f "$list" \
  >"$out/build.log" 2>&1; then
  if [[ -x $out/obj/sim ]]; then
    echo PASS >"$out/status"
  else
    echo "FAIL no simulator binary in $out/obj, see $out/build.log" >"$out/status"
  fi
else
  echo "FAIL build error, see $out/build.log" >"$out/status"
fi
