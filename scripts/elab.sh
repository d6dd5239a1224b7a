#!/usr/bin/env bash
# Elaboration checks
set -euo pipefail

if [ $# -ne 2 ]; then
  echo "usage: $0 FILELIST TOP" >&2
  exit 2
fi
filelist=$1
top=$2
root=$(cd "$(dirname "$0")/.." && pwd)
lib_dir=${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}/platforms/asap7/lib/NLDM
export TMPDIR=/tmp

work=$(mktemp -d /tmp/bmcd_elab.XXXXXX)
trap 'rm -rf "$work"' EXIT

# Drop the macro models, their Liberty cells stand in for them
grep -Ev '(^|/|[[:space:]])rtl/macros/' "$filelist" >"$work/files.f"

# Read the ICG cell and every memory macro as blackboxes
# BMCD_ASAP7_CELLS makes the clock gate instantiate the ICG cell, so the
# latch of its simulation model is never elaborated and any latch is an error.
libs=("$lib_dir"/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib "$lib_dir"/fake*.lib)
for lib in "${libs[@]}"; do
  [ -f "$lib" ] || { echo "elab: missing $lib" >&2; exit 1; }
done
{
  for lib in "${libs[@]}"; do
    echo "read_liberty -lib $lib"
  done
  echo "read_slang -D BMCD_ASAP7_CELLS -I rtl/common -f $work/files.f --top $top"
  echo "hierarchy -check -top $top"
  echo "proc"
  echo "tee -q -o $work/latches.txt printattrs t:\$dlatch t:\$adlatch t:\$dlatchsr"
  echo "flatten"
  echo "check -assert -nolatches -noinit"
} >"$work/elab.ys"

# Fail on latches, loops, undriven or multiply driven nets and initial values
echo "== elab $top from $filelist"
if ! (cd "$root" && yosys -q -l "$work/elab.log" -s "$work/elab.ys" >/dev/null 2>&1); then
  echo "elab: FAILED for $top"
  grep -E "^(ERROR|Warning)|error:" "$work/elab.log" | head -40 || true
  if [ -s "$work/latches.txt" ]; then
    echo "latches:"
    grep -o 'src="[^"]*"' "$work/latches.txt" | sort -u
  fi
  exit 1
fi
echo "elab: $top clean (no latch, loop, undriven or multiply driven net)"
