#!/usr/bin/env bash
# Run the formal proofs
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD_DIR:-$root/build}/formal
# Keep a relative build folder where it was asked for, since the tools run elsewhere
[[ $build == /* ]] || build=$PWD/$build
mkdir -p "$build"
export TMPDIR=/tmp

for tool in sby yosys yosys-smtbmc bitwuzla; do
  if ! command -v "$tool" >/dev/null; then
    echo "missing tool: $tool"
    exit 1
  fi
done

proofs=0
failed=0
shopt -s nullglob
files=("$root"/dv/formal/*.sby)
if [ ${#files[@]} -eq 0 ]; then
  echo "no .sby files in dv/formal"
  exit 1
fi

# Run every task of every file, a task folder per proof, FORMAL_JOBS files at once
run_file() {
  local name=$1 start=$SECONDS
  rm -rf "$build/$name" "$build/${name}"_*
  (cd "$root/dv/formal" && timeout "${FORMAL_TIMEOUT:-1800}" sby -f --prefix "$build/$name" "$name.sby") \
    >"$build/$name.log" 2>&1
  echo "== done $name ($((SECONDS - start)) s)"
}
for file in "${files[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "${FORMAL_JOBS:-4}" ]; do sleep 1; done
  echo "== start $(basename "$file" .sby)"
  run_file "$(basename "$file" .sby)" &
done
wait

# Report each task folder
printf '%-22s %-6s %6s  %-8s %s\n' proof mode depth result time
for file in "${files[@]}"; do
  name=$(basename "$file" .sby)
  log=$build/$name.log
  dirs=()
  for dir in "$build/$name" "$build/${name}"_*; do
    [ -f "$dir/config.sby" ] && dirs+=("$dir")
  done
  if [ ${#dirs[@]} -eq 0 ]; then
    printf '%-22s %-6s %6s  %-8s %s\n' "$name" - - ERROR "(no output, see $log)"
    proofs=$((proofs + 1))
    failed=$((failed + 1))
    continue
  fi
  for dir in "${dirs[@]}"; do
    proof=$(basename "$dir")
    result=ERROR
    [ -f "$dir/status" ] && result=$(awk '{print $1; exit}' "$dir/status")
    mode=$(awk '$1 == "mode" {print $2; exit}' "$dir/config.sby" 2>/dev/null)
    depth=$(awk '$1 == "depth" {print $2; exit}' "$dir/config.sby" 2>/dev/null)
    seconds=$(grep -o 'Elapsed clock time .*(\([0-9]*\))' "$dir/logfile.txt" 2>/dev/null |
      sed 's/.*(\([0-9]*\))/\1/' | tail -1)
    printf '%-22s %-6s %6s  %-8s %ss\n' "$proof" "${mode:-?}" "${depth:-?}" "$result" "${seconds:-?}"
    proofs=$((proofs + 1))
    # Anything but a pass fails, an undecided proof too
    if [ "$result" != PASS ]; then
      failed=$((failed + 1))
      grep -E 'failed (assertion|cover)|ERROR' "$dir/logfile.txt" 2>/dev/null | head -3 | sed 's/^/   /'
    fi
  done
done

echo "$((proofs - failed)) of $proofs proofs passed"
[ "$failed" -eq 0 ]
