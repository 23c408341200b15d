#!/usr/bin/env bash
# usage: times.sh build_dir [count]
# Lists the builds, case generations, seeds and proofs under build_dir by wall time, longest
# first, with the total CPU time of all of them.
set -euo pipefail

dir=${1:?usage: times.sh build_dir [count]}
count=${2:-25}

mapfile -t files < <(find "$dir" \( -name time -o -name '*.time' \) -type f | sort)
if ((${#files[@]} == 0)); then
  echo "times: no timing under $dir"
  exit 1
fi

# a job still running has an empty file
for file in "${files[@]}"; do
  [[ -s $file ]] || continue
  read -r kind wall user sys <"$file"
  job=${file#"$dir"/}
  job=${job%/time}
  job=${job%.time}
  printf '%s %s %s %s %s\n' "$wall" "$user" "$sys" "$kind" "$job"
done | sort -k1,1gr | awk -v count="$count" '
  { wall += $1; cpu += $2 + $3; jobs++ }
  NR <= count { printf "%9.1f s wall %9.1f s cpu  %-6s %s\n", $1, $2 + $3, $4, $5 }
  END { printf "%d jobs, %.1f s cpu in all, %.1f s wall added up\n", jobs, cpu, wall }'
