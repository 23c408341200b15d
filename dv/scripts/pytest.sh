#!/usr/bin/env bash
# usage: pytest.sh result_dir [test_file]
set -uo pipefail

dir=$1
file=${2:-}

rm -rf "$dir"
mkdir -p "$dir"

if [[ -z $file ]]; then
  echo "FAIL no pytest file found" >"$dir/result"
  exit 0
fi

python3 -m pytest -q -p no:cacheprovider "$file" </dev/null >"$dir/run.log" 2>&1
status=$?
if ((status == 0)); then
  echo "PASS" >"$dir/result"
elif ((status == 5)); then
  echo "FAIL no test collected" >"$dir/result"
else
  echo "FAIL pytest exit status $status, see $dir/run.log" >"$dir/result"
fi
