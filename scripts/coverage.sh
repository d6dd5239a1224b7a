#!/usr/bin/env bash
# Merged RTL coverage
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
out=${BUILD_DIR:-$root/build}/coverage
parallel=${PARALLEL:-4}
target=${COVERAGE_TARGET:-90}
[ $# -gt 0 ] || { echo "usage: coverage.sh BENCH [BENCH ...]"; exit 2; }
rm -rf "$out/annotated"

# Run the benches with coverage, unless make test has just done so
failed=0
if [ "${COVERAGE_RUN:-1}" = 1 ]; then
  COVERAGE=1 PARALLEL=$parallel "$root/scripts/run_tests.sh" "$@" || failed=1
fi
if ! ls "$out"/dat/*.dat >/dev/null 2>&1; then
  echo "COVERAGE FAILED: no coverage data in $out/dat"
  exit 1
fi

# Merge and annotate
cd "$root" || exit 1
verilator_coverage --write "$out/merged.dat" "$out"/dat/*.dat || exit 1
verilator_coverage --annotate "$out/annotated" --annotate-min 1 --annotate-points \
  "$out/merged.dat" >"$out/annotate.log" || exit 1
echo "== annotated sources in $out/annotated"

# Figures with the exclusions applied
python3 - "$out/merged.dat" dv/coverage/exclusions.txt "$target" "$out/uncovered.txt" \
  dv/coverage/unit_level.txt "$out" <<'EOF' || failed=1
import fnmatch, os, sys
from collections import defaultdict

merged, excl_path, target, uncovered_path = sys.argv[1], sys.argv[2], float(sys.argv[3]), sys.argv[4]
unit_path, out_dir = sys.argv[5], sys.argv[6]

# Read the exclusions: file glob, line, range or "all", reason
exclusions = []
for number, text in enumerate(open(excl_path), 1):
    text = text.strip()
    if not text or text.startswith("#"):
        continue
    fields = text.split(None, 2)
    if len(fields) < 3:
        sys.exit(f"COVERAGE FAILED: {excl_path}:{number} needs a file, a range and a reason")
    if fields[1] == "all":
        low, high = 1, 1 << 30
    else:
        low, _, high = fields[1].partition("-")
        low, high = int(low), int(high or low)
    exclusions.append([fields[0], low, high, 0])

def excluded(path, line):
    for entry in exclusions:
        if fnmatch.fnmatch(path, entry[0]) and entry[1] <= line <= entry[2]:
            entry[3] += 1
            return True
    return False

def lines_of(span, line):
    if not span:
        return [line]
    result = []
    for part in span.split(","):
        low, _, high = part.partition("-")
        result += range(int(low), int(high or low) + 1)
    return result

# Sum points over instances and benches
points = defaultdict(int)
for text in open(merged):
    if not text.startswith("C '"):
        continue
    key, count = text[3:].rsplit("' ", 1)
    fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
    ident = (fields["f"], int(fields["l"]), fields.get("n", ""), fields["t"], fields.get("o", ""),
             fields.get("S", ""))
    points[ident] += int(count)

line_hits = {}
covers = []
units = defaultdict(lambda: [0, 0, 0, 0])
for (path, line, _, kind, comment, span), count in sorted(points.items()):
    if kind == "user":
        covers.append((comment, path, line, count))
        continue
    if not path.startswith("rtl/") or kind not in ("line", "branch"):
        continue
    for covered in lines_of(span, line):
        if not excluded(path, covered):
            line_hits[(path, covered)] = max(line_hits.get((path, covered), 0), count)
    # Case items count as branches
    if (kind == "branch" or comment == "case") and not excluded(path, line):
        unit = units[path.split("/")[1]]
        unit[2] += 1
        unit[3] += count > 0

for entry in exclusions:
    if entry[3] == 0:
        print(f"WARNING exclusion {entry[0]} {entry[1]}-{entry[2]} matches no coverage point")

# Figures per unit and in total
for (path, _), count in line_hits.items():
    unit = units[path.split("/")[1]]
    unit[0] += 1
    unit[1] += count > 0
if not units or sum(u[0] for u in units.values()) == 0 or sum(u[2] for u in units.values()) == 0:
    sys.exit("COVERAGE FAILED: no RTL line or branch points found")

def percent(hit, total):
    return 100.0 * hit / total if total else 100.0

print(f"{'unit':8} {'lines':>13} {'line %':>7} {'branches':>13} {'branch %':>8}")
for name in sorted(units):
    lines, lines_hit, arms, arms_hit = units[name]
    print(f"{name:8} {lines_hit:6}/{lines:<6} {percent(lines_hit, lines):7.1f} "
          f"{arms_hit:6}/{arms:<6} {percent(arms_hit, arms):8.1f}")
for name in sorted(units):
    lines, lines_hit, arms, arms_hit = units[name]
    print(f"MEASURE line_coverage_percent_{name} {percent(lines_hit, lines):.1f}")
    print(f"MEASURE branch_coverage_percent_{name} {percent(arms_hit, arms):.1f}")
total = [sum(u[i] for u in units.values()) for i in range(4)]
figures = {"line_coverage_percent": percent(total[1], total[0]),
           "branch_coverage_percent": percent(total[3], total[2])}
for name, value in figures.items():
    print(f"MEASURE {name} {value:.2f}")
target_missed = [name for name, value in figures.items() if value < target]
for name in target_missed:
    print(f"COVERAGE TARGET MISSED {name} {figures[name]:.2f} below {target:g}")

# Uncovered runs of lines, largest first
runs = []
for path, line in sorted(key for key, count in line_hits.items() if count == 0):
    if runs and runs[-1][0] == path and line - runs[-1][2] <= 3 and not any(
            line_hits.get((path, between), 0) for between in range(runs[-1][2] + 1, line)):
        runs[-1][2] = line
        runs[-1][3] += 1
    else:
        runs.append([path, line, line, 1])
runs.sort(key=lambda run: -run[3])
with open(uncovered_path, "w") as report:
    for path, low, high, count in runs:
        report.write(f"{path}:{low}-{high} {count} lines\n")
for path, low, high, count in runs[:10]:
    print(f"UNCOVERED {path}:{low}-{high} {count} lines")

# Points that only a unit bench reaches: name, bench, test, reason
unit_level = {}
for number, text in enumerate(open(unit_path), 1):
    text = text.strip()
    if not text or text.startswith("#"):
        continue
    fields = text.split(None, 3)
    if len(fields) < 4:
        sys.exit(f"COVERAGE FAILED: {unit_path}:{number} needs a cover point, a bench, a test and a reason")
    unit_level[fields[0]] = fields[1:]

def unit_test_passed(bench, test):
    verdict = os.path.join(out_dir, bench.replace("/", "_"), test + ".verdict")
    return os.path.isfile(verdict) and open(verdict).read().split()[:1] == ["passed"]

# Test plan cover points. A missed point fails unless its unit test passed in this run.
if not covers:
    print("COVER none: no bench that builds the whole block ran, so no cover point was counted")
    sys.exit(1 if target_missed else 0)
hit = 0
unit = 0
missed = []
names = set()
for comment, path, line, count in covers:
    name = comment.split(".")[-1]
    names.add(name)
    if count:
        hit += 1
        print(f"COVER hit    {name} {path}:{line} {count}")
    elif name in unit_level and unit_test_passed(*unit_level[name][:2]):
        unit += 1
        bench, test, reason = unit_level[name]
        print(f"COVER unit   {name} {path}:{line} 0, covered by {bench} {test}: {reason}")
    else:
        missed.append(name)
        why = f", {' '.join(unit_level[name][:2])} did not pass in this run" if name in unit_level else ""
        print(f"COVER missed {name} {path}:{line} 0{why}")
for name in unit_level:
    if name not in names:
        missed.append(name)
        print(f"COVER missed {name}, listed in {unit_path} but not a cover point of the data")
print(f"MEASURE cover_points_hit {hit} of {len(covers)}")
print(f"MEASURE cover_points_unit_level {unit}")
if missed:
    print(f"COVERAGE FAILED: cover points missed: {' '.join(missed)}")
    sys.exit(1)
if target_missed:
    sys.exit(1)
EOF

if [ $failed -ne 0 ]; then
  echo "COVERAGE FAILED: a build, run or figure failed"
  exit 1
fi
echo "COVERAGE DONE"
