#!/usr/bin/env bash
# Netlist power at full load and at 25% slot occupancy
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD_DIR:-$root/build}
out=$build/power_top
synth=$build/synth/s/bmcd_top
netlist=$synth/netlist.v
limit=0.45
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
export TMPDIR=/tmp
mkdir -p "$out"

# Build the netlist bench, synthesizing first if needed
BUILD_ONLY=1 "$root/scripts/gate.sh" || exit 1
bench=$build/gate/obj/Vtb_bmcd_gate_top

# Dump both loads, two simulations at once
run_load() {
  (cd "$root" && timeout 7200 "$bench" +verilator+rand+reset+2 +slots="$2" \
    +seed=21 +saif="$out/$1.saif") >"$out/$1.log" 2>&1
  echo $? >"$out/$1.rc"
}
echo "== run 64 and 16 busy slots"
run_load full 64 &
run_load quarter 16
wait
for load in full quarter; do
  grep -E "^(MEASURE|ERROR)" "$out/$load.log" | head -10 | sed "s/^/   $load: /"
  if [ "$(cat "$out/$load.rc")" != 0 ] || ! grep -q "TEST PASSED" "$out/$load.log" ||
    [ ! -s "$out/$load.saif" ]; then
    echo "   $load: run FAILED (see $out/$load.log)"
    exit 1
  fi
done

# Report power with the simulated activity
for load in full quarter; do
  {
    for lib in "$synth"/lib/*.lib "$FLOW_HOME"/platforms/asap7/lib/NLDM/fake*.lib; do
      echo "read_liberty $lib"
    done
    echo "read_verilog $netlist"
    echo "link_design bmcd_top"
    echo "read_sdc $root/syn/constraints.sdc"
    echo "read_saif -scope tb_bmcd_gate_top/dut $out/$load.saif"
    echo "report_activity_annotation"
    echo "report_power -digits 6"
    echo "report_power -digits 6 -instances [get_cells -filter \"is_hierarchical==1\" *] > $out/${load}_units.txt"
    echo "exit"
  } >"$out/$load.tcl"
  if ! sta -no_init -exit "$out/$load.tcl" >"$out/${load}_sta.log" 2>&1; then
    echo "   $load: sta FAILED (see $out/${load}_sta.log)"
    exit 1
  fi
done

# Every pin must take its activity from the simulation
for load in full quarter; do
  annotated=$(awk '$1 == "saif" {print $2}' "$out/${load}_sta.log")
  missing=$(awk '$1 == "unannotated" {print $2}' "$out/${load}_sta.log")
  echo "   $load: ${annotated:-no} pins annotated, ${missing:-unknown} not annotated"
  if [ -z "$annotated" ] || [ "$annotated" = 0 ] || [ "${missing:-1}" != 0 ]; then
    echo "   $load: activity annotation incomplete (see $out/${load}_sta.log)"
    exit 1
  fi
done

# Dynamic power is internal plus switching, leakage left out
dynamic() { awk '$1 == "Total" && NF >= 5 {printf "%.6f", ($2 + $3) * 1000; exit}' "$out/$1_sta.log"; }
full=$(dynamic full)
quarter=$(dynamic quarter)
if [ -z "$full" ] || [ -z "$quarter" ] || [ ! -s "$out/full_units.txt" ]; then
  echo "   a power report has no total or no units (see $out/*_sta.log)"
  exit 1
fi
echo "== dynamic power in mW"
awk -v full="$full" -v quarter="$quarter" '
  NF == 5 && $1 ~ /^[0-9]/ {
    value = ($1 + $2) * 1000
    if (FILENAME ~ /full_units/) {a[$5] = value; sum_a += value} else {b[$5] = value; sum_b += value}
  }
  END {
    printf "   %-16s %10s %10s %7s\n", "unit", "full", "quarter", "ratio"
    for (u in a) printf "   %-16s %10.3f %10.3f %7.3f\n", u, a[u], b[u], (a[u] > 0) ? b[u] / a[u] : 0
    printf "   %-16s %10.3f %10.3f\n", "(top glue)", full - sum_a, quarter - sum_b
    printf "   %-16s %10.3f %10.3f %7.3f\n", "block", full, quarter, quarter / full
  }' "$out/full_units.txt" "$out/quarter_units.txt"
ratio=$(awk -v f="$full" -v q="$quarter" 'BEGIN {printf "%.3f", q / f}')
echo "MEASURE power_full_load_mw $full"
echo "MEASURE power_quarter_load_mw $quarter"
echo "MEASURE power_ratio $ratio"
if awk -v r="$ratio" -v l="$limit" 'BEGIN {exit !(r > l)}'; then
  echo "power: dynamic power at 25% occupancy is above $limit of full load"
  exit 3
fi
