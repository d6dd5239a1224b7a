#!/usr/bin/env python3
"""Draw and run one-line RTL mutants.

draw UNIT COUNT KIND BENCH TEST [FILE:FIRST-LAST]
                                  append COUNT new rows for rtl/UNIT (KIND is
                                  control or data), lines picked with shuf,
                                  from FILE lines FIRST to LAST if given;
                                  TEST "all" runs every test of the bench;
                                  MUTANT_FIRST_ID sets the lowest new id
run [UNIT|ID ...]                 apply each enabled row, or only those of
                                  the units and ids given, to a copy of the
                                  tree and run its test; a row is killed
                                  when the test fails after a clean build;
                                  a row with dv/mutants/eqy/ID.eqy is
                                  instead proved equivalent by eqy, and its
                                  control change in dv/mutants/eqy/
                                  controls.tsv must then fail the same
                                  proof; MUTANT_JOBS rows run at once (one
                                  per core), and their builds share one
                                  compiler cache in BUILD_DIR/ccache
follow                            move each row's line number, and each
                                  control's, to where its old text now
                                  stands in the file (nearest match), after
                                  edits above it
"""

import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
import tempfile
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
ENABLED = os.path.join(ROOT, "dv", "mutants", "enabled.txt")
CONTROLS = os.path.join(ROOT, "dv", "mutants", "eqy", "controls.tsv")
BUILD = os.path.abspath(os.environ.get("BUILD_DIR", os.path.join(ROOT, "build")))
CACHE = os.path.join(BUILD, "ccache")
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "bench", "test", "waiver"]

# Fixed operator list, first match on the line wins
CONTROL_OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!])>(?![>=])", ">="),
    (r"\bif \((.*)\)\s*(begin)?\s*$", None),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
]
DATA_OPERATORS = [
    (r"(?<![+])\+(?![+:])", "-"),
    (r"(?<![-])-(?![-:>])", "+"),
    (r">>>", ">>"),
    (r"\^", "&"),
    (r"~", ""),
    (r"\[(\d+)\]", None),
]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE, newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def eligible(text):
    stripped = text.strip()
    if not stripped or stripped.startswith("//") or stripped.startswith("`"):
        return False
    skip = ("module ", "input ", "output ", "localparam", "parameter", "wire ", "reg ", "end",
            "`include", "for (", "begin", "integer ", "genvar ")
    return not stripped.startswith(skip)


def mutate(text, kind):
    operators = CONTROL_OPERATORS if kind == "control" else DATA_OPERATORS
    for pattern, replacement in operators:
        match = re.search(pattern, text)
        if not match:
            continue
        if pattern.startswith(r"\bif"):
            condition = match.group(1)
            return text[: match.start(1)] + "!(" + condition + ")" + text[match.end(1):]
        if pattern == r"\[(\d+)\]":
            index = int(match.group(1))
            new_index = index + 1 if index == 0 else index - 1
            return text[: match.start()] + "[%d]" % new_index + text[match.end():]
        return text[: match.start()] + replacement + text[match.end():]
    return None


def draw(unit, count, kind, bench, test, region=None):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    files = sorted(
        os.path.join("rtl", unit, name)
        for name in os.listdir(os.path.join(ROOT, "rtl", unit))
        if name.endswith(".v")
    )
    first, last = 1, None
    if region:
        path, span = region.rsplit(":", 1)
        first, last = (int(value) for value in span.split("-"))
        if path not in files:
            sys.exit("%s is not a file of rtl/%s" % (path, unit))
        files = [path]
    candidates = []
    for path in files:
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, start=1):
                if number < first or (last is not None and number > last):
                    continue
                if (path, str(number)) in taken or not eligible(text):
                    continue
                if mutate(text.rstrip("\n"), kind) is not None:
                    candidates.append("%s:%d" % (path, number))
    if len(candidates) < count:
        sys.exit("only %d eligible lines in %s" % (len(candidates), unit))

    # Pick lines with shuf
    picked = subprocess.run(
        ["shuf", "-n", str(count)], input="\n".join(candidates) + "\n",
        capture_output=True, text=True, check=True,
    ).stdout.split()
    next_id = max([int(row["id"]) for row in rows] + [int(os.environ.get("MUTANT_FIRST_ID", "1")) - 1]) + 1
    for item in picked:
        path, number = item.rsplit(":", 1)
        with open(os.path.join(ROOT, path)) as handle:
            old = handle.read().split("\n")[int(number) - 1]
        rows.append({
            "id": str(next_id), "unit": unit, "kind": kind, "file": path, "line": number,
            "old": old.strip(), "new": mutate(old, kind).strip(), "bench": bench, "test": test,
            "waiver": "",
        })
        print("drew %d %s:%s" % (next_id, path, number))
        next_id += 1
    write_table(rows)


def replace_line(path, number, old, new):
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != old:
        return False
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def eqy(row, tree, name, gate):
    """Run dv/mutants/eqy/ID.eqy with gate in place of MUTATED."""
    with open(os.path.join(ROOT, "dv", "mutants", "eqy", "%s.eqy" % row["id"])) as handle:
        text = handle.read().replace("MUTATED", os.path.relpath(gate, tree))

    # Refuse the sat strategy, which passes any partition holding a register
    if re.search(r"^\s*use\s+sat\b", text, re.M):
        return "refused, sat strategy"
    with open(os.path.join(tree, name + ".eqy"), "w") as handle:
        handle.write(text)
    result = subprocess.run(
        ["eqy", "-j", "2", "-f", name + ".eqy"], cwd=tree, capture_output=True, text=True,
        env=dict(os.environ, TMPDIR="/tmp"),
    )
    if result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout:
        return "equivalent"
    if result.returncode != 0 and "partitions not equivalent" in result.stdout:
        return "not equivalent"
    return "undecided"


def prove_one(row, tree):
    """Prove a mutant equivalent after its control change fails the same proof."""
    mutated = os.path.join(tree, row["file"])
    gate = mutated[:-2] + "_gate.v"
    control = mutated[:-2] + "_control.v"
    os.replace(mutated, gate)
    shutil.copy(os.path.join(ROOT, row["file"]), mutated)
    shutil.copy(mutated, control)

    # Check that the proof sees a real change near the mutant
    with open(CONTROLS, newline="") as handle:
        changes = [item for item in csv.DictReader(handle, delimiter="\t") if item["id"] == row["id"]]
    if not changes or not replace_line(control, changes[0]["line"], changes[0]["old"], changes[0]["new"]):
        return "control missing"
    outcome = eqy(row, tree, "control", control)
    print("mutant %s control: %s" % (row["id"], outcome), flush=True)
    if outcome != "not equivalent":
        return "control %s" % outcome

    outcome = eqy(row, tree, "mutant", gate)
    return "equivalent" if outcome == "equivalent" else "survived"


def timing(output, log):
    """Build and test seconds of one row, with Verilator's own share of the build."""
    build = sum(int(value) for value in re.findall(r"^== built \S+ \((\d+) s\)", output, re.M))
    tests = [int(value)
             for value in re.findall(r"^== (?:passed|failed) \S+ \((\d+) s\)", output, re.M)]
    verilator = "?"
    if os.path.exists(log):
        with open(log, errors="replace") as handle:
            found = re.findall(r"Walltime ([\d.]+) s \(.*bld=([\d.]+)\)", handle.read())
        if found:
            verilator = "%.0f s, C++ %.0f" % tuple(float(value) for value in found[-1])
    return "build %d s (Verilator %s s), %d tests %d s" % (build, verilator, len(tests), sum(tests))


def run_one(row, work):
    tree = os.path.join(work, "tree%s" % row["id"])
    shutil.copytree(ROOT, tree, ignore=shutil.ignore_patterns("build", ".git"))
    if not replace_line(os.path.join(tree, row["file"]), row["line"], row["old"], row["new"]):
        return "line gone"
    if os.path.exists(os.path.join(ROOT, "dv", "mutants", "eqy", "%s.eqy" % row["id"])):
        return prove_one(row, tree)

    # Run the named test only
    bench_dir = os.path.join(tree, "dv", row["bench"])
    if row["test"] != "all":
        with open(os.path.join(bench_dir, "tests.txt")) as handle:
            wanted = [line for line in handle if line.split() and line.split()[0] == row["test"]]
        if not wanted:
            return "test missing"
        with open(os.path.join(bench_dir, "tests.txt"), "w") as handle:
            handle.writelines(wanted)
    # Stop at the first failing test, which is all a kill needs
    env = dict(os.environ, BUILD_DIR=os.path.join(tree, "build"), JOBS="2", PARALLEL="1",
               FIRST_FAIL="1", COVERAGE="0")
    env.setdefault("CCACHE_DIR", CACHE)
    result = subprocess.run(
        [os.path.join(tree, "scripts", "run_tests.sh"), row["bench"]],
        cwd=tree, env=env, capture_output=True, text=True,
    )
    log = os.path.join(tree, "build", row["bench"].replace("/", "_"), "build.log")
    print("mutant %s %s" % (row["id"], timing(result.stdout, log)), flush=True)
    if "build FAILED" in result.stdout:
        return "build error"
    # A wall-clock time-out is no kill, only the testbench's own watchdog is
    if "(exit 124" in result.stdout:
        return "time-out"
    if result.returncode != 0:
        return "killed"
    return "survived"


def source_files(path):
    """Lines of a file list, nested lists expanded."""
    lines = []
    with open(os.path.join(ROOT, path)) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("-f "):
                lines += source_files(line[3:].strip())
            elif line:
                lines.append(line)
    return lines


def whole_block(bench):
    return any(re.search(r"rtl/bmcd_[sa]\.f|rtl/top/", line)
               for line in source_files(os.path.join("dv", bench, "files.f")))


def run(names):
    rows = read_table()
    with open(ENABLED) as handle:
        enabled = {line.strip() for line in handle if line.strip() and not line.startswith("#")}
    selected = [
        row for row in rows
        if row["unit"] in enabled and (not names or row["unit"] in names or row["id"] in names)
    ]
    if not selected:
        sys.exit("no enabled mutants")
    problems = 0
    with tempfile.TemporaryDirectory(dir=os.environ.get("TMPDIR", "/tmp")) as work:
        def task(row):
            start = time.monotonic()
            outcome = run_one(row, work)
            shutil.rmtree(os.path.join(work, "tree%s" % row["id"]), ignore_errors=True)
            return outcome, time.monotonic() - start

        # Start the eqy proofs first, because one of them runs longer than any test
        def proved(row):
            return os.path.exists(os.path.join(ROOT, "dv", "mutants", "eqy", "%s.eqy" % row["id"]))

        # Take the whole-block rows next, as the longest builds. Then take the
        # rows bench by bench in turns, so that the first row of each bench
        # fills the compiler cache before the others of that bench build.
        turn = {}
        seen = {}
        for row in sorted(selected, key=lambda row: int(row["id"])):
            turn[row["id"]] = seen.get(row["bench"], 0)
            seen[row["bench"]] = turn[row["id"]] + 1
        whole = {bench: whole_block(bench) for bench in seen}
        selected.sort(key=lambda row: (
            not proved(row), not whole[row["bench"]], turn[row["id"]], int(row["id"])))

        # Run MUTANT_JOBS mutants at a time, reporting each as it ends
        workers = int(os.environ.get("MUTANT_JOBS", str(os.cpu_count() or 4)))
        print("running %d mutants, %d at a time" % (len(selected), workers), flush=True)
        if os.environ.get("OBJCACHE", shutil.which("ccache")):
            print("compiler cache in %s" % os.environ.get("CCACHE_DIR", CACHE), flush=True)
        with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
            futures = {pool.submit(task, row): row for row in selected}
            outcomes = {}
            for future in concurrent.futures.as_completed(futures):
                row = futures[future]
                outcomes[row["id"]], seconds = future.result()
                print("done mutant %s: %s (%.0f s)" % (row["id"], outcomes[row["id"]], seconds),
                      flush=True)
        for row in sorted(selected, key=lambda row: int(row["id"])):
            outcome = outcomes[row["id"]]
            waived = outcome == "survived" and row["waiver"]
            print("mutant %s %s:%s %s%s" % (
                row["id"], row["file"], row["line"], outcome, " (waived)" if waived else ""))
            if outcome not in ("killed", "equivalent") and not waived:
                problems += 1
    killed = len(selected) - problems
    print("%d passed, %d failed" % (killed, problems))
    return 1 if problems else 0


def follow():
    rows = read_table()
    with open(CONTROLS, newline="") as handle:
        controls = list(csv.DictReader(handle, delimiter="\t"))
    files = {row["id"]: row["file"] for row in rows}
    lost = 0
    for label, row, path in [("mutant", row, row["file"]) for row in rows] + [
        ("control", control, files[control["id"]]) for control in controls
    ]:
        with open(os.path.join(ROOT, path)) as handle:
            lines = [line.strip() for line in handle.read().split("\n")]
        matches = [index + 1 for index, line in enumerate(lines) if line == row["old"]]
        if not matches:
            print("%s %s: old text gone from %s" % (label, row["id"], path))
            lost += 1
            continue
        nearest = min(matches, key=lambda number: abs(number - int(row["line"])))
        if nearest != int(row["line"]):
            print("%s %s: %s line %s -> %d" % (label, row["id"], path, row["line"], nearest))
            row["line"] = str(nearest)
    write_table(rows)
    with open(CONTROLS, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=["id", "line", "old", "new"], delimiter="\t",
                                lineterminator="\n")
        writer.writeheader()
        writer.writerows(controls)
    return 1 if lost else 0


def main():
    if len(sys.argv) >= 2 and sys.argv[1] == "draw" and len(sys.argv) in (7, 8):
        draw(sys.argv[2], int(sys.argv[3]), sys.argv[4], sys.argv[5], sys.argv[6],
             sys.argv[7] if len(sys.argv) == 8 else None)
        return 0
    if len(sys.argv) == 2 and sys.argv[1] == "follow":
        return follow()
    if len(sys.argv) >= 2 and sys.argv[1] == "run":
        return run(sys.argv[2:])
    print(__doc__)
    return 2


if __name__ == "__main__":
    sys.exit(main())
