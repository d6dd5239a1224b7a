#!/usr/bin/env bash
# Merged RTL coverage
#
# Usage: coverage.sh BENCH [BENCH ...]
# Builds each bench with line and user coverage, runs its tests except the
# known_ ones, merges the data and prints line, branch and cover-point
# figures for rtl/ with the exclusions of dv/coverage/exclusions.txt.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
out=${BUILD_DIR:-$root/build}/coverage
parallel=${PARALLEL:-4}
target=${COVERAGE_TARGET:-90}
[ $# -gt 0 ] || { echo "usage: coverage.sh BENCH [BENCH ...]"; exit 2; }
rm -rf "$out/dat" "$out/annotated"
mkdir -p "$out/dat"

# List a file list with its nested -f lists expanded
flat_files() {
  local line
  while read -r line; do
    case $line in
      "-f "*) flat_files "$root/${line#-f }" ;;
      *) echo "$line" ;;
    esac
  done <"$1"
}

# Build one bench with coverage
build_bench() {
  local bench=$1 name top extra=()
  name=$(echo "$bench" | tr '/' '_')
  top=$(cat "$root/dv/$bench/top.txt")
  # Bind the cover points wherever the whole block is built
  if flat_files "$root/dv/$bench/files.f" | grep -qE 'rtl/bmcd_[sa]\.f|rtl/top/'; then
    extra=(dv/coverage/bmcd_cover_points.sv)
  fi
  # Split the evaluation functions, because gcc takes about twenty minutes on
  # the whole block's unsplit functions once they carry coverage counters.
  if (cd "$root" && verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    -O2 --x-assign unique --x-initial unique -Irtl/common \
    --coverage-line --coverage-user dv/coverage/coverage.vlt --output-split-cfuncs 1000 \
    --top-module "$top" -f "dv/$bench/files.f" "${extra[@]}" \
    --Mdir "$out/$name/obj" -o "V$top" --build-jobs "${JOBS:-2}" >"$out/$name/build.log" 2>&1); then
    echo "== built $bench"
  else
    echo "== build FAILED $bench (see $out/$name/build.log)"
    tail -20 "$out/$name/build.log"
    return 1
  fi
}

# Run one test, writing its own coverage file
run_test() {
  local bench=$1 test=$2 args=$3 name top log rc
  name=$(echo "$bench" | tr '/' '_')
  top=$(cat "$root/dv/$bench/top.txt")
  log=$out/$name/$test.log
  # shellcheck disable=SC2086
  (cd "$root" && timeout "${TEST_TIMEOUT:-1200}" "$out/$name/obj/V$top" +verilator+rand+reset+2 \
    $args "+verilator+coverage+file+$out/dat/$name.$test.dat") >"$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$log" && [ -s "$out/dat/$name.$test.dat" ]; then
    echo "== passed $bench/$test"
  else
    echo "== run FAILED $bench/$test (exit $rc, see $log)"
    return 1
  fi
}
export -f run_test
export root out

# Keep the benches that compile RTL, once each
benches=()
for bench in $(printf '%s\n' "$@" | awk '!seen[$0]++'); do
  [ -f "$root/dv/$bench/files.f" ] || { echo "== no bench dv/$bench"; exit 1; }
  if flat_files "$root/dv/$bench/files.f" | grep -q 'rtl/'; then
    benches+=("$bench")
    mkdir -p "$out/$(echo "$bench" | tr '/' '_')"
  else
    echo "== skip $bench, it compiles no RTL"
  fi
done

# Build PARALLEL benches at a time
failed=0
pids=()
for bench in "${benches[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do sleep 1; done
  build_bench "$bench" &
  pids+=($!)
done
for pid in "${pids[@]}"; do wait "$pid" || failed=1; done
[ $failed -eq 0 ] || { echo "COVERAGE FAILED: a build failed"; exit 1; }

# Run every test except listed known issues, PARALLEL at a time. The last
# benches start first, because the top-level runs are the longest.
for ((index = ${#benches[@]} - 1; index >= 0; index--)); do
  bench=${benches[index]}
  while read -r test args; do
    [ -z "$test" ] && continue
    case $test in \#* | known_*) continue ;; esac
    printf '%s\t%s\t%s\n' "$bench" "$test" "$args"
  done <"$root/dv/$bench/tests.txt"
done >"$out/runs.tsv"
echo "== $(wc -l <"$out/runs.tsv") runs"
if ! xargs -a "$out/runs.tsv" -d '\n' -P "$parallel" -I{} \
  bash -c 'IFS=$'"'"'\t'"'"' read -r b t a <<<"$1"; run_test "$b" "$t" "$a"' _ {}; then
  failed=1
fi

# Merge and annotate
cd "$root" || exit 1
verilator_coverage --write "$out/merged.dat" "$out"/dat/*.dat || exit 1
verilator_coverage --annotate "$out/annotated" --annotate-min 1 --annotate-points \
  "$out/merged.dat" >"$out/annotate.log" || exit 1
echo "== annotated sources in $out/annotated"

# Figures with the exclusions applied
python3 - "$out/merged.dat" dv/coverage/exclusions.txt "$target" "$out/uncovered.txt" <<'EOF' || failed=1
import fnmatch, sys
from collections import defaultdict

merged, excl_path, target, uncovered_path = sys.argv[1], sys.argv[2], float(sys.argv[3]), sys.argv[4]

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
for name, value in figures.items():
    if value < target:
        print(f"COVERAGE TARGET MISSED {name} {value:.2f} below {target:g}")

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

# Test plan cover points
hit = 0
for comment, path, line, count in covers:
    hit += count > 0
    print(f"COVER {'hit   ' if count else 'missed'} {comment} {path}:{line} {count}")
print(f"MEASURE cover_points_hit {hit} of {len(covers)}")
EOF

if [ $failed -ne 0 ]; then
  echo "COVERAGE FAILED: a build, run or figure failed"
  exit 1
fi
echo "COVERAGE DONE"
