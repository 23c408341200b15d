#!/usr/bin/env bash
# usage: draw.sh unit count [test]
set -euo pipefail

cd "$(dirname "$0")/../.."

unit=${1:?unit name}
count=${2:?count}
test=${3:-${unit#ugr_}}
table=dv/mutants/mutants.tsv
here=dv/mutants

mapfile -t files < <(ls rtl/"$unit".sv rtl/"$unit"_*.sv 2>/dev/null | grep -vE '_(chk|pkg)\.sv$' || true)
if ((${#files[@]} == 0)); then
  echo "draw: no RTL file for $unit"
  exit 1
fi

if [[ ! -f $table ]]; then
  {
    echo "# Deliberate test bugs. Each row is applied to a copy of the repository under build/mutants/, never"
    echo "# to the work tree, and must make its test (the bench run by make test-bench-<test>) fail on the"
    echo "# seed of the row, the one that kills it. Rows are only added. A row leaves the table only when it"
    echo "# no longer builds or its line is gone."
    printf 'id\tfile\tline\tclass\toperator\told\tnew\ttest\tseed\n'
  } >"$table"
fi

# lines already in the table are not drawn again
taken=$(awk -F'\t' '!/^#/ && $1 != "id" { print $2 "\t" $3 }' "$table")
candidates=$(python3 "$here/mutate.py" lines "${files[@]}" |
  awk -F'\t' -v taken="$taken" '
    BEGIN { n = split(taken, rows, "\n"); for (i = 1; i <= n; i++) seen[rows[i]] = 1 }
    !(($1 "\t" $2) in seen)')

# half control, half data, the other class making up a shortfall
control_lines=$(grep -cP '\tcontrol$' <<<"$candidates" || true)
data_lines=$(grep -cP '\tdata$' <<<"$candidates" || true)
control=$(((count + 1) / 2))
data=$((count - control))
if ((control > control_lines)); then
  data=$((data + control - control_lines))
  control=$control_lines
elif ((data > data_lines)); then
  control=$((control + data - data_lines))
  data=$data_lines
fi
picked=$(
  grep -P '\tcontrol$' <<<"$candidates" | shuf -n "$control" || true
  grep -P '\tdata$' <<<"$candidates" | shuf -n "$data" || true
)
if (($(grep -c . <<<"$picked") < count)); then
  echo "draw: $unit has too few lines left for $count mutants"
  exit 1
fi

last=$(awk -F'\t' '!/^#/ && $1 ~ /^M[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table")
while IFS=$'\t' read -r file line class; do
  fault=$(python3 "$here/mutate.py" fault "$file" "$line" "$class")
  last=$((last + 1))
  printf 'M%03d\t%s\t%s\t%s\t%s\t%s\t1\n' "$last" "$file" "$line" "$class" "$fault" "$test" >>"$table"
done <<<"$picked"
echo "draw: added $count rows for $unit to $table"
