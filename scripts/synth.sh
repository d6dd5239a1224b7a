#!/usr/bin/env bash
# Synthesis, timing and power on ASAP7
set -euo pipefail

if [ $# -lt 2 ] || [ $# -gt 3 ]; then
  echo "usage: $0 FILELIST TOP [ACTIVITY.vcd|ACTIVITY.saif]" >&2
  echo "  ACTIVITY_SCOPE=tb/dut names TOP inside the activity file" >&2
  echo "  SYNTH_PARAMS='-G DEPTH=2048' overrides top parameters" >&2
  echo "  SYNTH_DIR sets the output folder (default build/synth)" >&2
  exit 2
fi
filelist=$(realpath "$1")
top=$2
activity=${3:+$(realpath "$3")}
root=$(cd "$(dirname "$0")/.." && pwd)
lib_dir=${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}/platforms/asap7/lib/NLDM
out=${SYNTH_DIR:-$root/build/synth}/$top
mkdir -p "$out/lib"

# ABC keeps a Liberty cache under TMPDIR, so give each run its own short one
TMPDIR=$(mktemp -d /tmp/bmcd_synth.XXXXXX)
export TMPDIR
trap 'rm -rf "$TMPDIR"' EXIT

# Unpack the slow-corner RVT cells for ABC
std_libs=()
# The AO library goes first because ABC takes units and defaults from it.
for group in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
  SEQ_RVT_SS_nldm_220123 SIMPLE_RVT_SS_nldm_211120; do
  source_lib=$lib_dir/asap7sc7p5t_$group.lib
  lib=$out/lib/asap7sc7p5t_$group.lib
  if [ -f "$source_lib.gz" ]; then
    gzip -dc "$source_lib.gz" >"$lib"
  else
    cp "$source_lib" "$lib"
  fi
  std_libs+=("$lib")
done
macro_libs=("$lib_dir"/fakeram*.lib "$lib_dir"/fakeregfile*.lib)
seq_lib=${std_libs[3]}
# Flow dont-use list, plus DFFHQx4, which dfflibmap would take for its true
# output although DFFHQNx1 and an inverter are smaller
dont_use="-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*"
dont_use+=" -dont_use DFFHQx4_ASAP7_75t_R"
liberty_args=$(printf -- "-liberty %s " "${std_libs[@]}")

# Drop the macro models, their Liberty cells stand in for them
grep -Ev '(^|/|[[:space:]])rtl/macros/' "$filelist" >"$out/files.f"

# Give ABC a drive and load, so it buffers and sizes the netlist
printf "set_driving_cell BUFx2_ASAP7_75t_R\nset_load 3.898\n" >"$out/abc.constr"

# Synthesize with the hierarchy kept, so area and power come out per module
{
  for lib in "${std_libs[@]}" "${macro_libs[@]}"; do
    echo "read_liberty -lib $lib"
  done
  echo "read_slang -D BMCD_ASAP7_CELLS -I rtl/common -f $out/files.f --top $top --keep-hierarchy ${SYNTH_PARAMS:-}"
  echo "hierarchy -check -top $top"
  echo "synth -top $top"
  echo "dfflibmap -liberty $seq_lib $dont_use"
  echo "abc -D 3051 -constr $out/abc.constr $liberty_args $dont_use"
  echo "hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L"
  echo "setundef -zero"
  echo "splitnets"
  echo "opt_clean -purge"
  echo "check -assert -mapped"
  echo "tee -o $out/area.txt stat $liberty_args $(printf -- "-liberty %s " "${macro_libs[@]}")"
  echo "write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v"
} >"$out/synth.ys"

echo "== synth $top from $1"
SECONDS=0
if ! (cd "$root" && yosys -l "$out/synth.log" -s "$out/synth.ys" >/dev/null 2>&1); then
  echo "synth: yosys FAILED (see $out/synth.log)"
  grep -E "^ERROR|error:" "$out/synth.log" | head -20 || true
  exit 1
fi
echo "   yosys took $((SECONDS / 60)) min"

# Sum area per module over its instances, submodules not included
awk '/^=== / {module = $2; sub(/\$.*/, "", module)}
     /^ *[0-9]+ .*cells$/ && module != "" && module != "design" {
       cells[module] += $1; instances[module]++}
     /Chip area for module/ {area[module] += $NF}
     /Chip area for top module/ {total = $NF}
     END {
       printf "%-40s %9s %9s %12s\n", "module", "instances", "cells", "area um2"
       for (m in cells) printf "%-40s %9d %9d %12.1f\n", m, instances[m], cells[m], area[m]
       if (total == "") for (m in area) total = area[m]
       printf "%-40s %9s %9s %12.1f\n", "total", "", "", total
     }' "$out/area.txt"

# Time with OpenSTA, standard cells first so times are in ps
sta_header() {
  for lib in "${std_libs[@]}" "${macro_libs[@]}"; do
    echo "read_liberty $lib"
  done
  echo "read_verilog $out/netlist.v"
  echo "link_design $top"
  echo "read_sdc $root/syn/constraints.sdc"
}
run_sta() {
  SECONDS=0
  if ! sta -no_init -exit "$out/$1.tcl" >>"$out/sta.log" 2>&1; then
    echo "synth: sta FAILED (see $out/sta.log)"
    tail -20 "$out/sta.log"
    exit 1
  fi
  echo "   OpenSTA took $((SECONDS / 60)) min"
  if grep -qE "^(Error|Warning: .*(not found|unknown))" "$out/sta.log"; then
    echo "synth: sta reported errors (see $out/sta.log)"
    grep -E "^(Error|Warning)" "$out/sta.log" | head -20
    exit 1
  fi
}
{
  sta_header
  echo "# Reset is not buffered before placement, so only data pins are timed."
  echo "if {[llength [get_ports -quiet rst_n]]} { set_false_path -from [get_ports rst_n] }"
  echo "report_checks -path_delay max -format full_clock_expanded -digits 1"
  echo "report_worst_slack -max -digits 1"
  echo "report_tns -digits 1"
  echo "report_checks -path_delay max -format end -group_path_count 1000000 -endpoint_path_count 1 > $out/endpoints.txt"
  echo "exit"
} >"$out/timing.tcl"

echo "== time $top with OpenSTA"
rm -f "$out/sta.log"
run_sta timing
slack=$(awk '/^worst slack/ {print $NF}' "$out/sta.log")
tns=$(awk '/^tns/ {print $NF}' "$out/sta.log")
if [ -z "$slack" ] || [ -z "$tns" ]; then
  echo "synth: could not read slack from $out/sta.log"
  exit 1
fi

# Cells, area, macros and worst setup slack per first-level instance
awk -v top="$top" '
  function unit(name) {
    if (index(name, "$" top ".") == 0) return "(" top ")"
    sub(".*[$]" top "[.]", "", name)
    sub(/[.].*/, "", name)
    return name
  }
  FILENAME ~ /area.txt$/ && /^=== design hierarchy/ {hierarchy = 1; next}
  FILENAME ~ /area.txt$/ && /^=== / {module = $2; next}
  FILENAME ~ /area.txt$/ && !hierarchy && $3 ~ /^fake/ {macros[unit(module)] += $1}
  FILENAME ~ /area.txt$/ && !hierarchy && NF == 3 && $3 == "cells" {
    cells[unit(module)] += $1; area[unit(module)] += $2; total_cells += $1}
  FILENAME ~ /area.txt$/ && /Chip area for top module/ {total_area = $NF}
  FILENAME ~ /endpoints.txt$/ && $NF ~ /^[(](MET|VIOLATED)[)]$/ {
    name = $1
    value = $(NF - 1) + 0
    sub(/\/[^\/]*$/, "", name)
    u = (index(name, "/") > 0) ? substr(name, 1, index(name, "/") - 1) : "(" top ")"
    if (!(u in slack) || value < slack[u]) slack[u] = value
    if (worst == "" || value < worst) worst = value
    endpoints++
  }
  END {
    printf "%-20s %9s %12s %7s %12s\n", "unit", "cells", "area um2", "macros", "slack ps"
    for (u in cells)
      printf "%-20s %9d %12.1f %7d %12s\n", u, cells[u], area[u], macros[u],
        (u in slack) ? sprintf("%.1f", slack[u]) : "-"
    for (m in macros) total_macros += macros[m]
    printf "%-20s %9d %12.1f %7d %12.1f\n", "block", total_cells, total_area, total_macros, worst
    if (endpoints == 0) exit 1
  }' "$out/area.txt" "$out/endpoints.txt" || {
  echo "synth: no endpoint or area figures to sum"
  exit 1
}

# Name the ends of the worst path
awk '/^Startpoint:/ && !from {from = $2} /^Endpoint:/ && !to {to = $2}
     END {printf "worst path from %s to %s\n", from, to; exit (from == "" || to == "")}' \
  "$out/sta.log" || {
  echo "synth: no worst path in $out/sta.log"
  exit 1
}
echo "MEASURE ${top}_worst_setup_slack_ps $slack"
echo "MEASURE ${top}_tns_ps $tns"

# Estimate power in a second run. Without an activity file, inputs toggle 0.1
# per cycle and OpenSTA propagates that. Gated clocks then count as free
# running, so only a VCD or SAIF shows what clock gating saves. make synth sets
# SYNTH_POWER=0 to skip this guess on the whole block.
if [ -n "$activity" ] || [ "${SYNTH_POWER:-1}" != 0 ]; then
  {
    sta_header
    if [ -n "$activity" ]; then
      case $activity in
        *.saif) echo "read_saif -scope ${ACTIVITY_SCOPE:?set ACTIVITY_SCOPE} $activity" ;;
        *.vcd) echo "read_vcd -scope ${ACTIVITY_SCOPE:?set ACTIVITY_SCOPE} $activity" ;;
        *) echo "synth: activity must be .vcd or .saif" >&2; exit 2 ;;
      esac
    else
      echo "set_power_activity -input -activity 0.1"
    fi
    echo "report_power -digits 4"
    echo "report_power -digits 6 -instances [get_cells -filter \"is_hierarchical==1\" *] > $out/power_units.txt"
    echo "exit"
  } >"$out/power.tcl"
  echo "== estimate power of $top with OpenSTA"
  run_sta power
  total_power=$(awk '/^Total/ {print $(NF-1)}' "$out/sta.log")
  if [ -z "$total_power" ]; then
    echo "synth: could not read power from $out/sta.log"
    exit 1
  fi
  sed -n '/^Group/,/^Total/p' "$out/sta.log"
  echo "power of the top's submodules:"
  sed -n '4,$p' "$out/power_units.txt" | sort -gr -k4 | head -40
  if [ -n "$activity" ]; then
    echo "power activity: $activity"
  else
    echo "power activity: default (inputs 0.1 per cycle, propagated)"
  fi
  echo "MEASURE ${top}_power_w $total_power"
fi
if awk -v s="$slack" 'BEGIN {exit !(s < 0)}'; then
  echo "synth: setup violated at 3051 ps"
  exit 3
fi
