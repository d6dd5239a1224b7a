#!/usr/bin/env bash
# Build and run testbenches
#
# Usage: run_tests.sh BENCH [BENCH ...]
# Each bench is a folder under dv/ holding files.f (paths from the
# repository root), a top module named in top.txt and tests.txt with one
# run per line: a name followed by plusargs. A run passes when the
# simulator exits 0 and prints "TEST PASSED". A test whose name starts with
# known_ is a listed known issue: it runs and is reported, but its failure
# does not fail the suite. PARALLEL benches run at once (default 1).
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD_DIR:-$root/build}
parallel=${PARALLEL:-1}

# Build one bench and run its tests, counts go to the last line
run_bench() {
  local bench=$1
  local dir=$root/dv/$bench
  local name out top passed=0 failed=0 known=0
  name=$(echo "$bench" | tr '/' '_')
  out=$build/$name
  top=$(cat "$dir/top.txt")
  mkdir -p "$out"
  echo "== build $bench"
  if ! (cd "$root" && verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    -O2 --x-assign unique --x-initial unique -Irtl/common \
    ${VERILATOR_EXTRA:-} --top-module "$top" -f "$dir/files.f" \
    --Mdir "$out/obj" -o "V$top" --build-jobs "${JOBS:-4}" >"$out/build.log" 2>&1); then
    echo "   build FAILED (see $out/build.log)"
    tail -20 "$out/build.log"
    echo "failed: $bench:build"
    echo "COUNTS 0 1 0"
    return
  fi
  while read -r test args; do
    [ -z "$test" ] && continue
    case $test in \#*) continue ;; esac
    local log=$out/$test.log rc
    echo "== run $bench/$test"
    # shellcheck disable=SC2086
    (cd "$root" && timeout "${TEST_TIMEOUT:-1200}" "$out/obj/V$top" +verilator+rand+reset+2 $args) >"$log" 2>&1
    rc=$?
    if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$log"; then
      grep -E "^(MEASURE|INFO)" "$log" | sed 's/^/   /'
      echo "   passed"
      passed=$((passed + 1))
    elif [[ $test == known_* ]]; then
      echo "   FAILED, listed as a known issue (exit $rc, see $log)"
      known=$((known + 1))
    else
      echo "   FAILED (exit $rc, see $log)"
      tail -15 "$log" | sed 's/^/   /'
      echo "failed: $bench/$test"
      failed=$((failed + 1))
    fi
  done <"$dir/tests.txt"
  echo "COUNTS $passed $failed $known"
}

# Run the benches, PARALLEL at a time
mkdir -p "$build"
logs=()
for bench in "$@"; do
  log=$build/$(echo "$bench" | tr '/' '_').summary
  logs+=("$log")
  if [ "$parallel" -le 1 ]; then
    run_bench "$bench" | tee "$log" | grep -v '^COUNTS'
  else
    while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do sleep 1; done
    echo "== start $bench"
    (run_bench "$bench" >"$log" 2>&1; echo "== done $bench") &
  fi
done
wait
if [ "$parallel" -gt 1 ]; then
  for log in "${logs[@]}"; do grep -v '^COUNTS' "$log"; done
fi

# Add up
passed=0
failed=0
known=0
for log in "${logs[@]}"; do
  read -r _ p f k < <(grep '^COUNTS' "$log" | tail -1)
  passed=$((passed + ${p:-0}))
  failed=$((failed + ${f:-1}))
  known=$((known + ${k:-0}))
done
grep -h '^failed: ' "${logs[@]}"
[ "$known" -gt 0 ] && echo "$known known issues failed as listed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
