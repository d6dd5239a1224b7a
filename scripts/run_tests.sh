#!/usr/bin/env bash
# Build and run testbenches
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD_DIR:-$root/build}
# Keep a relative build folder where it was asked for, since the tools run elsewhere
[[ $build == /* ]] || build=$PWD/$build
parallel=${PARALLEL:-1}
coverage=${COVERAGE:-0}
first_fail=${FIRST_FAIL:-0}

if [ $# -eq 0 ]; then
  cat <<'EOF'
usage: run_tests.sh BENCH [BENCH ...]

Each bench is a folder under dv/ with files.f, top.txt (the top module) and
tests.txt (a test name and its plusargs per line). A test passes when the
simulator exits 0 and prints "TEST PASSED". A failing test named known_* is
reported but does not fail the suite.

BUILD_DIR     build folder (build)
PARALLEL      builds and runs at once (1)
JOBS          compile jobs per build (4)
COVERAGE=1    build with line and user coverage and keep one data file per
              passing test in BUILD_DIR/coverage/dat for scripts/coverage.sh
FIRST_FAIL=1  skip the remaining tests once one has failed
TEST_TIMEOUT  seconds per test (3600), a guard against a hung process only,
              since every testbench ends on its own cycle watchdog
TEST_ONLY     run only the tests of these names, separated by spaces
BUILD_LOCK    lock file that whole-block builds hold, so that checkouts take turns
OPT_FAST      C++ optimization of the benches that hold the whole block (-O2)
OBJCACHE      compiler cache for the C++ of every build (ccache where it is
              installed, set it empty for none), kept in CCACHE_DIR
              (BUILD_DIR/ccache)
EOF
  exit 2
fi

if [ "$coverage" = 1 ]; then
  out_root=$build/coverage
  rm -rf "$out_root/dat"
  mkdir -p "$out_root/dat" "$out_root/discard"
else
  out_root=$build
fi
stop_file=$out_root/.stop
mkdir -p "$out_root"
rm -f "$stop_file"

# Cache the C++ objects of the builds. Every bench compiles the same Verilator
# runtime, and a rebuild after a small change reuses every unchanged file.
OBJCACHE=${OBJCACHE-$(command -v ccache)}
if [ -n "$OBJCACHE" ]; then
  export OBJCACHE
  export CCACHE_DIR=${CCACHE_DIR:-$build/ccache}
  export CCACHE_BASEDIR=${CCACHE_BASEDIR:-$root}
  echo "== compiler cache $OBJCACHE in $CCACHE_DIR"
fi

bench_name() { echo "$1" | tr '/' '_'; }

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

# Build one bench, the status goes to a file
build_bench() {
  local bench=$1 out top extra=() lock=() start whole=0
  out=$out_root/$(bench_name "$bench")
  top=$(cat "$root/dv/$bench/top.txt")
  mkdir -p "$out"
  rm -f "$out/build.status"
  start=$SECONDS
  flat_files "$root/dv/$bench/files.f" | grep -qE 'rtl/bmcd_[sa]\.f|rtl/top/' && whole=1

  # Compile the whole block at -O2 instead of the -Os that Verilator picks.
  # Its tests then take about 40% less CPU time, which outweighs the longer
  # compile, while the short tests of the unit benches would lose by it.
  if [ "$whole" = 1 ]; then
    extra=(-MAKEFLAGS "OPT_FAST=${OPT_FAST:--O2}")
    # Hold BUILD_LOCK, where set, so that whole-block builds of several checkouts queue
    [ -n "${BUILD_LOCK:-}" ] && lock=(flock "$BUILD_LOCK")
  fi
  if [ "$coverage" = 1 ]; then
    # Split the evaluation functions, because gcc takes about twenty minutes on
    # the whole block's unsplit functions once they carry coverage counters.
    extra+=(--coverage-line --coverage-user dv/coverage/coverage.vlt --output-split-cfuncs 1000)
    [ "$whole" = 1 ] && extra+=(dv/coverage/bmcd_cover_points.sv)
  fi
  # shellcheck disable=SC2086
  if (cd "$root" && "${lock[@]}" verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    -O2 --x-assign unique --x-initial unique -Irtl/common ${VERILATOR_EXTRA:-} "${extra[@]}" \
    --top-module "$top" -f "dv/$bench/files.f" \
    --Mdir "$out/obj" -o "V$top" --build-jobs "${JOBS:-4}" >"$out/build.log" 2>&1); then
    echo "ok" >"$out/build.status"
    echo "== built $bench ($((SECONDS - start)) s)"
  else
    echo "failed" >"$out/build.status"
    echo "== build FAILED $bench ($((SECONDS - start)) s)"
  fi
}

# Run one test, the verdict goes to a file
run_test() {
  local bench=$1 test=$2 args=$3 out top log rc verdict start data
  out=$out_root/$(bench_name "$bench")
  top=$(cat "$root/dv/$bench/top.txt")
  log=$out/$test.log
  data=()
  if [ "$coverage" = 1 ]; then
    # Known issues run, but their coverage is not counted
    case $test in
      known_*) data=("+verilator+coverage+file+$out_root/discard/$(bench_name "$bench").$test.dat") ;;
      *) data=("+verilator+coverage+file+$out_root/dat/$(bench_name "$bench").$test.dat") ;;
    esac
  fi
  start=$SECONDS
  # shellcheck disable=SC2086
  (cd "$root" && timeout "${TEST_TIMEOUT:-3600}" "$out/obj/V$top" +verilator+rand+reset+2 $args \
    "${data[@]}") >"$log" 2>&1
  rc=$?
  verdict=failed
  if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$log"; then
    verdict=passed
    if [ "$coverage" = 1 ] && [[ $test != known_* ]] && [ ! -s "$out_root/dat/$(bench_name "$bench").$test.dat" ]; then
      echo "no coverage data written" >>"$log"
      verdict=failed
    fi
  fi
  echo "$verdict $rc" >"$out/$test.verdict"
  echo "== $verdict $bench/$test ($((SECONDS - start)) s)"
  if [ "$verdict" = failed ] && [[ $test != known_* ]] && [ "$first_fail" = 1 ]; then
    touch "$stop_file"
  fi
}

# Tests of a bench as bench, name and plusargs
list_tests() {
  local test args
  while read -r test args; do
    [ -z "$test" ] && continue
    case $test in \#*) continue ;; esac
    if [ -n "${TEST_ONLY:-}" ] && [[ " $TEST_ONLY " != *" $test "* ]]; then
      continue
    fi
    printf '%s\t%s\t%s\n' "$1" "$test" "$args"
  done <"$root/dv/$1/tests.txt"
}

# Check the benches, once each
benches=()
declare -A rank
for bench in $(printf '%s\n' "$@" | awk '!seen[$0]++'); do
  for part in files.f top.txt tests.txt; do
    [ -f "$root/dv/$bench/$part" ] || { echo "no dv/$bench/$part"; exit 1; }
  done
  if [ -n "${TEST_ONLY:-}" ] && [ -z "$(list_tests "$bench")" ]; then
    echo "no test of dv/$bench is named in TEST_ONLY"
    exit 1
  fi
  rank[$bench]=${#benches[@]}
  benches+=("$bench")
  rm -f "$out_root/$(bench_name "$bench")/build.status" "$out_root/$(bench_name "$bench")"/*.verdict
done

# Queue the tests of a built bench ahead of those of benches listed before it
queue_tests() {
  local line queued=()
  mapfile -t queued < <(
    { printf '%s\n' "${pending_runs[@]}"; list_tests "$1"; } | grep -v '^$' |
      while IFS= read -r line; do printf '%s\t%s\n' "${rank[${line%%$'\t'*}]}" "$line"; done |
      sort -s -t $'\t' -k1,1nr | cut -f2-
  )
  pending_runs=("${queued[@]}")
}

# Build and run, PARALLEL jobs at a time. The last benches build and run
# first, because the top-level ones build and run longest. A bench's runs
# start as soon as it is built, ahead of further builds and of the runs of
# shorter benches still waiting.
pending_builds=()
for ((index = ${#benches[@]} - 1; index >= 0; index--)); do pending_builds+=("${benches[index]}"); done
pending_runs=()
building=()
running=()
while :; do
  still=()
  for pid in "${running[@]}"; do kill -0 "$pid" 2>/dev/null && still+=("$pid"); done
  running=("${still[@]}")

  # Queue the tests of finished builds
  still=()
  for bench in "${building[@]}"; do
    status_file=$out_root/$(bench_name "$bench")/build.status
    if [ -f "$status_file" ]; then
      if [ "$(cat "$status_file")" = ok ]; then
        queue_tests "$bench"
      fi
    else
      still+=("$bench")
    fi
  done
  building=("${still[@]}")

  # Start jobs, runs first
  while [ "${#running[@]}" -lt "$parallel" ]; do
    if [ "${#pending_runs[@]}" -gt 0 ]; then
      IFS=$'\t' read -r bench test args <<<"${pending_runs[0]}"
      pending_runs=("${pending_runs[@]:1}")
      # Skip the rest after a first failure
      if [ "$first_fail" = 1 ] && [ -e "$stop_file" ]; then
        echo "skipped" >"$out_root/$(bench_name "$bench")/$test.verdict"
        echo "== skipped $bench/$test"
        continue
      fi
      echo "== run $bench/$test"
      run_test "$bench" "$test" "$args" &
      running+=($!)
    elif [ "${#pending_builds[@]}" -gt 0 ]; then
      bench=${pending_builds[0]}
      pending_builds=("${pending_builds[@]:1}")
      building+=("$bench")
      echo "== build $bench"
      build_bench "$bench" &
      running+=($!)
    else
      break
    fi
  done

  if [ "${#running[@]}" -eq 0 ] && [ "${#pending_runs[@]}" -eq 0 ] &&
    [ "${#pending_builds[@]}" -eq 0 ] && [ "${#building[@]}" -eq 0 ]; then
    break
  fi
  sleep 0.2
done
wait

# Report every bench in the order given
passed=0
failed=0
known=0
failures=()
for bench in "${benches[@]}"; do
  out=$out_root/$(bench_name "$bench")
  echo "== bench $bench"
  if [ "$(cat "$out/build.status" 2>/dev/null)" != ok ]; then
    echo "   build FAILED (see $out/build.log)"
    tail -20 "$out/build.log" 2>/dev/null | sed 's/^/   /'
    failures+=("$bench:build")
    failed=$((failed + 1))
    continue
  fi
  while IFS=$'\t' read -r _ test _; do
    log=$out/$test.log
    verdict=missing
    rc=none
    [ -f "$out/$test.verdict" ] && read -r verdict rc <"$out/$test.verdict"
    echo "== test $bench/$test"
    if [ "$verdict" = passed ]; then
      grep -E "^(MEASURE|INFO)" "$log" | sed 's/^/   /'
      echo "   passed"
      passed=$((passed + 1))
    elif [ "$verdict" = skipped ]; then
      echo "   skipped after an earlier failure"
      failures+=("$bench/$test")
      failed=$((failed + 1))
    elif [[ $test == known_* ]]; then
      echo "   FAILED, listed as a known issue (exit $rc, see $log)"
      known=$((known + 1))
    else
      echo "   FAILED (exit $rc, see $log)"
      tail -15 "$log" 2>/dev/null | sed 's/^/   /'
      failures+=("$bench/$test")
      failed=$((failed + 1))
    fi
  done < <(list_tests "$bench")
done

# Add up
for failure in "${failures[@]}"; do echo "failed: $failure"; done
[ "$known" -gt 0 ] && echo "$known known issues failed as listed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
