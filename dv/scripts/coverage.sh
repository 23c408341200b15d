#!/usr/bin/env bash
# usage: coverage.sh results_dir exclusions_file cover_points_file known_failing_file run_name...
set -euo pipefail

results=$1
exclusions=$2
points=$3
known=$4
shift 4

for file in "$exclusions" "$points" "$known"; do
  if [[ ! -f $file ]]; then
    echo "coverage: $file is missing"
    exit 1
  fi
done
if (($# == 0)); then
  echo "coverage: no run named"
  exit 1
fi

data=()
for name in "$@"; do
  if [[ -f $results/$name/coverage.dat ]]; then
    data+=("$results/$name/coverage.dat")
  fi
done
if ((${#data[@]} == 0)); then
  echo "coverage: no coverage.dat under $results"
  exit 1
fi

verilator_coverage --write "$results/merged.dat" "${data[@]}"
verilator_coverage --write-info "$results/merged.info" "$results/merged.dat"

python3 - "$results" "$exclusions" "$points" "$known" "$@" <<'EOF'
import collections
import glob
import os
import re
import sys

results, exclusions_path, points_path, known_path = sys.argv[1:5]
names = sys.argv[5:]
TARGET = 90.0
failures = []


def shipped(path):
    return (path.startswith("rtl/") and path.endswith(".sv")
            and not re.search(r"_(chk|pkg)\.sv$", path))


# runs: a failed run still counts, but is named
known = {}
for raw in open(known_path):
    line = raw.strip()
    if line and not line.startswith("#"):
        name, _, reason = line.partition(" ")
        known[name] = reason.strip()


def known_reason(name):
    while name:
        if name in known:
            return known[name]
        if "/" not in name:
            return None
        name = name.rsplit("/", 1)[0]
    return None


unknown_failed = 0
missing = 0
for name in names:
    result_path = os.path.join(results, name, "result")
    verdict = "FAIL no result"
    if os.path.exists(result_path):
        verdict = open(result_path).readline().strip()
    has_data = os.path.exists(os.path.join(results, name, "coverage.dat"))
    if verdict != "PASS":
        reason = known_reason(name)
        note = f" (known: {reason})" if reason else ""
        print(f"coverage: run {name} failed: {verdict.removeprefix('FAIL ')}{note}")
        unknown_failed += reason is None
    if not has_data:
        print(f"coverage: run {name} left no coverage.dat")
        missing += 1
print(f"coverage: {len(names) - missing} of {len(names)} runs left coverage data")
if unknown_failed:
    failures.append(f"failed runs not known to fail: {unknown_failed}")
if missing:
    failures.append(f"runs without data: {missing}")

# exclusions: file, then first-last or function:name, then the reason
exclusions = []
for number, raw in enumerate(open(exclusions_path), 1):
    line = raw.strip()
    if not line or line.startswith("#"):
        continue
    parts = line.split(None, 2)
    if len(parts) < 3:
        sys.exit(f"coverage: {exclusions_path}:{number}: exclusion without a reason: {line}")
    path, where, reason = parts
    if not shipped(path) or not os.path.exists(path):
        sys.exit(f"coverage: {exclusions_path}:{number}: {path} is not a shipped RTL file")
    if where.startswith("function:"):
        function = where.split(":", 1)[1]
        text = open(path).read().splitlines()
        first = next((index + 1 for index, source in enumerate(text)
                      if re.search(rf"\bfunction\b.*\b{re.escape(function)}\s*\(", source)), None)
        if first is None:
            sys.exit(f"coverage: {exclusions_path}:{number}: no function {function} in {path}")
        last = next((index + 1 for index in range(first, len(text))
                     if re.match(r"\s*endfunction\b", text[index])), None)
        if last is None:
            sys.exit(f"coverage: {exclusions_path}:{number}: function {function} has no end")
    elif re.fullmatch(r"\d+(-\d+)?", where):
        first, _, last = where.partition("-")
        first, last = int(first), int(last or first)
    else:
        sys.exit(f"coverage: {exclusions_path}:{number}: cannot parse {where}")
    exclusions.append({"path": path, "where": where, "first": first, "last": last,
                       "reason": reason, "lines": 0, "branches": 0})


def exclusion_of(path, line):
    for entry in exclusions:
        if entry["path"] == path and entry["first"] <= line <= entry["last"]:
            return entry
    return None


# lines from the lcov info: a line is hit when any point on it is
lines = collections.defaultdict(dict)
source = None
for raw in open(os.path.join(results, "merged.info")):
    raw = raw.strip()
    if raw.startswith("SF:"):
        source = raw[3:]
    elif raw.startswith("DA:") and source and shipped(source):
        number, count = raw[3:].split(",")[:2]
        line = int(number)
        lines[source][line] = max(lines[source].get(line, 0), int(count))

# branch arms of if, else, case items and ?: from the merged data, where Verilator records them
# as line or branch points, because the info file lumps the arms of a line together
branches = collections.defaultdict(lambda: collections.defaultdict(int))
user = collections.Counter()
for raw in open(os.path.join(results, "merged.dat")):
    if not raw.startswith("C '"):
        continue
    body, count = raw.rstrip("\n").rsplit("' ", 1)
    fields = dict(re.findall(r"\x01([^\x02]+)\x02([^\x01]*)", body[2:]))
    arm = fields.get("t") == "branch" or (fields.get("t") == "line" and fields.get("o") != "block")
    if arm and shipped(fields.get("f", "")):
        key = (int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
        branches[fields["f"]][key] += int(count)
    elif fields.get("t") == "user":
        user[fields.get("o", "")] += int(count)

if not lines:
    sys.exit("coverage: no RTL line points in the merged data")

totals = {"lines": [0, 0], "branches": [0, 0]}
rows = []
for path in sorted(set(lines) | set(branches)):
    row = {}
    for kind, points in (("lines", {line: hits for line, hits in lines[path].items()}),
                         ("branches", {key: hits for key, hits in branches[path].items()})):
        hit = count = 0
        for key, hits in points.items():
            entry = exclusion_of(path, key if kind == "lines" else key[0])
            if entry:
                entry[kind] += 1
                continue
            count += 1
            hit += hits > 0
        totals[kind][0] += hit
        totals[kind][1] += count
        row[kind] = (hit, count)
    rows.append((path, row))


def percent(hit, count):
    return 100.0 * hit / count if count else 100.0


print(f"{'file':34} {'lines':24} {'branches':24}")
for path, row in rows:
    cells = []
    for kind in ("lines", "branches"):
        hit, count = row[kind]
        cells.append(f"{hit:>7}/{count:<8} {percent(hit, count):5.1f} %")
    print(f"{path:34} {cells[0]} {cells[1]}")

for path in sorted(glob.glob("rtl/*.sv")):
    if shipped(path) and path not in lines and path not in branches:
        print(f"coverage: {path} has no coverage points in any run")

for entry in exclusions:
    print(f"coverage: excluded {entry['path']} {entry['where']}: {entry['lines']} lines, "
          f"{entry['branches']} branches ({entry['reason']})")
    if entry["lines"] + entry["branches"] == 0:
        failures.append(f"exclusion {entry['path']} {entry['where']} matches no point")

for kind, (hit, count) in totals.items():
    value = percent(hit, count) if count else 0.0
    verdict = "met" if value >= TARGET else "MISSED"
    print(f"coverage: {kind} {hit}/{count} = {value:.1f} % (target {TARGET:.0f} %) {verdict}")
    if value < TARGET:
        failures.append(f"{kind} below {TARGET:.0f} %")

# cover points of the test plan: cover properties named cov_<what>
wanted = []
for raw in open(points_path):
    line = raw.strip()
    if line and not line.startswith("#"):
        wanted.append(line.split(None, 1)[0])
if not wanted:
    sys.exit("coverage: the cover-point list is empty")
missed = 0
for name in wanted:
    if name not in user:
        print(f"coverage: cover point {name} is not in the data")
        failures.append(f"cover point {name} not in the data")
        continue
    verdict = "hit" if user[name] else "MISSED"
    print(f"coverage: cover point {name} {user[name]} {verdict}")
    missed += user[name] == 0
if missed:
    failures.append(f"cover points missed: {missed}")
for name in sorted(set(user) - set(wanted)):
    if name.startswith("cov_"):
        print(f"coverage: cover point {name} is not in {points_path}")
        failures.append(f"cover point {name} not listed")

if failures:
    print("coverage: FAILED (" + ", ".join(failures) + ")")
    sys.exit(1)
print("coverage: passed")
EOF
