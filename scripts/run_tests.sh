#!/usr/bin/env bash
# Build and run testbenches
#
# Usage: run_tests.sh BENCH [BENCH ...]
# Each bench is a folder under dv/ holding files.f (paths from the
# repository root), a top module named in top.txt and tests.txt with one
# run per line: a name followed by plusargs. A run passes when the
# simulator exits 0 and prints "TEST PASSED". A test whose name starts with
# known_ is a listed known issue: it runs and is reported, but its failure
# does not fail the suite.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD_DIR:-$root/build}
passed=0
failed=0
known=0
failures=()

for bench in "$@"; do
  dir=$root/dv/$bench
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
    failed=$((failed + 1))
    failures+=("$bench:build")
    continue
  fi
  while read -r test args; do
    [ -z "$test" ] && continue
    case $test in \#*) continue ;; esac
    log=$out/$test.log
    echo "== run $bench/$test"
    # shellcheck disable=SC2086
    timeout "${TEST_TIMEOUT:-1200}" "$out/obj/V$top" +verilator+rand+reset+2 $args >"$log" 2>&1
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
      failed=$((failed + 1))
      failures+=("$bench/$test")
    fi
  done <"$dir/tests.txt"
done

for f in "${failures[@]+"${failures[@]}"}"; do echo "failed: $f"; done
[ "$known" -gt 0 ] && echo "$known known issues failed as listed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
