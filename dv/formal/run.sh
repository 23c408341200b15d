#!/usr/bin/env bash
# usage: run.sh out_dir [sby file ...]
set -uo pipefail

out=${1:?usage: run.sh out_dir [sby file ...]}
shift
files=("$@")
if ((${#files[@]} == 0)); then
  mapfile -t files < <(find dv/formal -name '*.sby' | sort)
fi
jobs=${FORMAL_JOBS:-2}
limit=${FORMAL_TIMEOUT:-480}

# abc inside Yosys hangs when TMPDIR is a long path
export TMPDIR=/tmp

if ! command -v sby >/dev/null || ! command -v yosys >/dev/null; then
  echo "formal: sby or yosys not found"
  exit 1
fi
if ((${#files[@]} == 0)); then
  echo "formal: no .sby file"
  exit 1
fi

rm -rf "$out"
mkdir -p "$out"

# value of an option or engine line for one task; lines may carry a task prefix
setting() {
  local file=$1 section=$2 key=$3 task=$4
  awk -v section="[$section]" -v key="$key" -v task="$task" '
    /^\[/ { inside = ($0 == section); next }
    !inside || NF == 0 { next }
    {
      line = $0
      if (match(line, /^[^:]*:/)) {
        split(substr(line, 1, RLENGTH - 1), names, " ")
        hit = 0
        for (i in names) if (names[i] == task) hit = 1
        if (!hit) next
        line = substr(line, RLENGTH + 1)
      }
      sub(/^ +/, "", line)
      if (key == "" || index(line, key " ") == 1) { value = (key == "") ? line : substr(line, length(key) + 2) }
    }
    END { print value }
  ' "$file"
}

tasks_of() {
  awk '/^\[/ { inside = ($0 == "[tasks]"); next } inside && NF { print $1 }' "$1"
}

run_one() {
  local file=$1 task=$2
  local name mode depth engine method dir status result
  name=$(basename "$file" .sby)_$task
  dir=$out/$name
  mode=$(setting "$file" options mode "$task")
  depth=$(setting "$file" options depth "$task")
  engine=$(setting "$file" engines "" "$task")
  case $mode in
    prove)
      if [[ $engine == "abc pdr" ]]; then
        method="unbounded, abc pdr"
      else
        method="unbounded, k-induction of depth ${depth:-20} (${engine})"
      fi
      ;;
    bmc) method="bounded, depth ${depth:-20} from reset (${engine})" ;;
    cover) method="cover, depth ${depth:-20} from reset (${engine})" ;;
    *) method="unknown mode '$mode'" ;;
  esac

  local TIMEFORMAT="$name %R %U %S"
  {
    time timeout "$limit" sby -f -d "$dir" "$file" "$task" >"$out/$name.log" 2>&1
    status=$?
  } 2>"$out/$name.time"
  if ((status == 124)); then
    result="FAIL time-out after $limit s"
  elif ((status != 0)); then
    status=$(grep -m1 -oE 'DONE \([A-Z]+' "$out/$name.log" | sed 's/DONE (//')
    result="FAIL, sby ${status:-ERROR}, see $out/$name.log"
  elif ! grep -q 'DONE (PASS' "$out/$name.log"; then
    result="FAIL no PASS in $out/$name.log"
  else
    result="PASS"
  fi
  echo "$name: $result, $method" >"$out/$name.result"
}

export -f run_one setting
export out limit

# unbounded proofs usually run longest, so they start first, then bounded ones, then covers
for file in "${files[@]}"; do
  mapfile -t tasks < <(tasks_of "$file")
  if ((${#tasks[@]} == 0)); then
    echo "$(basename "$file" .sby): FAIL no task listed" >"$out/$(basename "$file" .sby).result"
    continue
  fi
  for task in "${tasks[@]}"; do
    case $(setting "$file" options mode "$task") in
      prove) rank=0 ;;
      bmc) rank=1 ;;
      *) rank=2 ;;
    esac
    printf '%s\t%s\t%s\n' "$rank" "$file" "$task"
  done
done | sort -s -t$'\t' -k1,1n | cut -f2- | tr '\t' '\n' |
  xargs -d '\n' -n 2 -P "$jobs" bash -c 'run_one "$0" "$1"'

failed=0
for result in "$out"/*.result; do
  [[ -e $result ]] || { echo "formal: no result written"; exit 1; }
  cat "$result"
  grep -q ': PASS,' "$result" || failed=1
done

if ((failed)); then
  echo "formal: FAILED"
  exit 1
fi
echo "formal: passed"
