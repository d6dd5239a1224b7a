#!/usr/bin/env bash
# Gate-level power at full load and at 25% slot occupancy
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD_DIR:-$root/build}
[[ $build == /* ]] || build=$PWD/$build
# POWER_BUILD=a runs bmcd_pre of build A as a netlist; the block sums come from build S
power_build=${POWER_BUILD:-s}
filelist=rtl/bmcd_$power_build.f
out=$build/power
[ "$power_build" = s ] || out=$build/power_$power_build
lib_dir=${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}/platforms/asap7/lib/NLDM
limit=0.45
seed=21
export TMPDIR=/tmp

# Units run together share one bench build, the groups run one after another
default_groups="in,fft,plan,csr,rpt tmon,soft vv post pfb"
[ "$power_build" = s ] || default_groups=pre
groups=${POWER_GROUPS:-$default_groups}
# REPORT_ONLY=1 reports the runs already in the build folder again, without synthesis or simulation
report_only=${REPORT_ONLY:-0}
declare -A instance=([in]=in [pfb]=pfb [fft]=fft [post]=post [vv]=demod [pre]=demod [soft]=soft_output
  [tmon]=tmon [rpt]=rpt [plan]=plan [csr]=csr)
mkdir -p "$out"

# Synthesize a unit alone with the settings of make synth
synthesize() {
  local unit=$1 rc netlist
  netlist=$out/synth/bmcd_$unit/netlist.v
  if [ -s "$netlist" ] && [ -z "$(cd "$root" && find rtl -newer "$netlist" -name '*.v*')" ]; then
    return 0
  fi
  echo "== synthesize bmcd_$unit"
  SYNTH_DIR=$out/synth "$root/scripts/synth.sh" "$root/$filelist" "bmcd_$unit" >"$out/synth_$unit.log" 2>&1
  rc=$?
  # A setup violation still leaves a netlist whose power is valid.
  if [ $rc != 0 ] && [ $rc != 3 ] || [ ! -s "$netlist" ]; then
    echo "   synthesis FAILED (see $out/synth_$unit.log)"
    return 1
  fi
  grep "^MEASURE" "$out/synth_$unit.log" | sed 's/^/   /'
}

# Give the netlist the parameters that the top sets, fixed at the values it was synthesized with
simulation_netlist() {
  local unit=$1 netlist=$out/synth/bmcd_$unit/netlist.v
  awk -v top="bmcd_$unit" '
    FNR == NR {
      if (match($0, /^ *parameter integer [A-Z_]+ *= *[0-9]+/)) {
        split(substr($0, RSTART, RLENGTH), field, /[ =]+/)
        names[++count] = field[4]
        values[count] = field[5]
      }
      next
    }
    {print}
    $1 == "module" && index($2, top "(") == 1 {header = 1}
    header && /\);$/ {
      header = 0
      for (i = 1; i <= count; i++) {
        printf "  parameter integer %s = %s;\n", names[i], values[i]
        printf "  initial if (%s != %s) $fatal(1, \"%s netlist needs %s = %s\");\n",
          names[i], values[i], top, names[i], values[i]
      }
    }' "$root/rtl/$unit/bmcd_$unit.v" "$netlist" >"$2"
}

# Build the top-level bench with the group's units as netlists and the rest as RTL
build_bench() {
  local group=$1 dir=$2 unit netlists=()
  rm -f "$dir"/*.power "$dir"/*.saif
  mkdir -p "$dir"
  cp "$root/$filelist" "$dir/rtl.f"
  for unit in ${group//,/ }; do
    synthesize "$unit" || return 1
    simulation_netlist "$unit" "$dir/bmcd_$unit.v"
    netlists+=("$dir/bmcd_$unit.v")
    grep -v "^rtl/$unit/" "$dir/rtl.f" >"$dir/rtl.f.next" && mv "$dir/rtl.f.next" "$dir/rtl.f"
  done

  # A netlist module that shares a name with an RTL module would be replaced silently
  clash=$(cat "${netlists[@]}" | awk '$1 == "module" {sub(/\(.*/, "", $2); print $2}' | sort |
    comm -12 - <(cd "$root" && grep -ho '^module [a-z0-9_]*' $(grep '\.v$' "$dir/rtl.f") |
      awk '{print $2}' | sort))
  if [ -n "$clash" ]; then
    echo "   netlist modules clash with RTL modules: $clash"
    return 1
  fi

  # Trace the nets of the netlists and the two levels above them. A module whose
  # tracing is off hides every instance below it, so bmcd_top and the bench stay on.
  {
    echo '`verilator_config'
    grep -h '\.s\?v$' "$dir/rtl.f" "$root/dv/gate/files.f" |
      grep -v -e '^rtl/top/bmcd_top.v$' -e tb_bmcd_gate_top.sv |
      sed 's/.*/tracing_off -file "&"/'
    echo 'tracing_off -file "*/cells.v"'
    echo 'tracing_off -file "*/ICGx1_ASAP7_75t_R.v"'
  } >"$dir/trace.vlt"
  # Compile without optimization, which saves more time on these netlists than the runs lose
  echo "== build the bench with $group as netlists"
  if ! (cd "$root" && verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    -O2 --x-assign unique --x-initial unique -Irtl/common --trace-saif --trace-underscore \
    --top-module tb_bmcd_gate_top "$dir/trace.vlt" -f "$dir/rtl.f" "${netlists[@]}" "$out/cells.v" \
    dv/power/frontend/ICGx1_ASAP7_75t_R.v -f dv/gate/files.f --Mdir "$dir/obj" -o Vtb_bmcd_gate_top \
    --build-jobs "${JOBS:-2}" -MAKEFLAGS OPT_FAST=-O0) >"$dir/build.log" 2>&1; then
    echo "   build FAILED (see $dir/build.log)"
    grep -m 10 "%Error" "$dir/build.log"
    return 1
  fi
}

# Run one load with the same seed and dump the netlists over the window
# Give build A time slots long enough for a preamble burst at rate code 2
run_args=()
[ "$power_build" = s ] || run_args=(+l_ts=100)

run_load() {
  local dir=$1 load=$2 slots=$3
  (cd "$root" && timeout 7200 "$dir/obj/Vtb_bmcd_gate_top" +verilator+rand+reset+2 +slots="$slots" \
    +seed=$seed "${run_args[@]}" +saif="$dir/$load.saif") >"$dir/$load.log" 2>&1
  echo $? >"$dir/$load.rc"
}

# Report one unit's power from its own run, and fail on a pin without activity
report_unit() {
  local dir=$1 unit=$2 load=$3 netlist log scope lib opened
  netlist=$out/synth/bmcd_$unit/netlist.v
  log=$dir/${unit}_$load.log
  scope=tb_bmcd_gate_top/dut/${instance[$unit]}
  opened=$(awk '/^INFO SAIF opened at/ {print $5}' "$dir/$load.log")
  if ! python3 "$root/scripts/saif_cell_pins.py" "$netlist" "bmcd_$unit" "$dir/$load.saif" "$scope" \
    "${opened:?no SAIF opening time in $dir/$load.log}" "$dir/${unit}_$load.saif" >"$log" 2>&1; then
    echo "   bmcd_$unit $load: cell pin activity FAILED (see $log)"
    return 1
  fi
  {
    for lib in "$out"/synth/bmcd_"$unit"/lib/*.lib "$lib_dir"/fake*.lib; do
      echo "read_liberty $lib"
    done
    echo "read_verilog $netlist"
    echo "link_design bmcd_$unit"
    echo "read_sdc $root/syn/constraints.sdc"
    # Give clock-gate outputs the ideal transition of the root clock. Without a clock
    # tree a gate drives thousands of flops with a transition of several ns, and
    # OpenSTA caps a pin's toggle density at about 1.6 per transition time.
    echo 'set gates [get_cells -quiet -hierarchical -filter "is_clock_gate == 1" *]'
    echo 'if {$gates != ""} {set_assigned_transition 0 [get_pins -of_objects $gates -filter "direction == output"]}'
    echo "read_saif -scope $scope $dir/${unit}_$load.saif"
    echo "report_activity_annotation -report_unannotated"
    echo "report_power -digits 6"
    echo "exit"
  } >"$dir/${unit}_$load.tcl"
  if ! sta -no_init -exit "$dir/${unit}_$load.tcl" >>"$log" 2>&1; then
    echo "   bmcd_$unit $load: sta FAILED (see $log)"
    return 1
  fi
  annotated=$(awk '$1 == "saif" {print $2}' "$log")
  missing=$(awk '$1 == "unannotated" {print $2}' "$log")
  if [ -z "$annotated" ] || [ "$annotated" = 0 ] || [ "${missing:-1}" != 0 ]; then
    echo "   bmcd_$unit $load: ${annotated:-no} pins annotated, ${missing:-unknown} not (see $log)"
    return 1
  fi

  # Keep internal plus switching power in mW, per group and in total
  awk -v unit="$unit" -v load="$load" '
    $1 ~ /^(Sequential|Combinational|Clock|Macro|Total)$/ && NF >= 5 {
      printf "%s %s %s %.6f\n", unit, load, $1, ($2 + $3) * 1000
      found++
    }
    END {if (found != 5) exit 1}' "$log" >"$dir/${unit}_$load.power" || {
    echo "   bmcd_$unit $load: no power groups in $log"
    return 1
  }
  echo "   bmcd_$unit $load: $annotated pins annotated, $(awk '$3 == "Total" {print $4}' \
    "$dir/${unit}_$load.power") mW dynamic"
}

# Build the cell models once from the Liberty files that synthesis used
[ "$report_only" = 1 ] || synthesize in || exit 1
if [ "$report_only" != 1 ] && [ ! -s "$out/cells.v" ]; then
  {
    for lib in "$out"/synth/bmcd_in/lib/*.lib; do
      echo "read_liberty -ignore_miss_func $lib"
    done
    echo "write_verilog -noattr $out/cells.v"
  } >"$out/cells.ys"
  yosys -q -s "$out/cells.ys" >"$out/cells.log" 2>&1 || {
    echo "cell models FAILED (see $out/cells.log)"
    exit 1
  }
fi

for group in $groups; do
  dir=$out/${group//,/_}
  if [ "$report_only" != 1 ]; then
    build_bench "$group" "$dir" || exit 1
    echo "== run 64 and 16 busy slots"
    run_load "$dir" full 64 &
    run_load "$dir" quarter 16
    wait
  fi
  for load in full quarter; do
    grep -E "^(MEASURE|ERROR)" "$dir/$load.log" | head -10 | sed "s/^/   $load: /"
    if [ "$(cat "$dir/$load.rc")" != 0 ] || ! grep -q "TEST PASSED" "$dir/$load.log" ||
      [ ! -s "$dir/$load.saif" ]; then
      echo "   $load: run FAILED (see $dir/$load.log)"
      exit 1
    fi
  done

  for unit in ${group//,/ }; do
    for load in full quarter; do
      report_unit "$dir" "$unit" "$load" || exit 1
    done
  done
done

# Build A measures its demodulator only
if [ "$power_build" != s ]; then
  echo "== build $power_build runs passed, no block sum"
  exit 0
fi

# Sum the units, every one of which must have both figures
: >"$out/units.power"
for unit in in pfb fft post vv soft tmon rpt plan csr; do
  for load in full quarter; do
    files=("$out"/*/"${unit}_$load.power")
    if [ ! -f "${files[0]}" ] || [ ${#files[@]} != 1 ]; then
      echo "bmcd_$unit has no $load figure, or more than one"
      exit 1
    fi
    cat "${files[0]}" >>"$out/units.power"
  done
done
echo "== dynamic power in mW (internal plus switching)"
awk -v limit="$limit" '
  {power[$1, $2, $3] = $4}
  !($1 in seen) {seen[$1] = 1; order[++count] = $1}
  END {
    printf "   %-10s %9s %9s %6s   %s\n", "unit", "full", "quarter", "ratio",
      "quarter: sequential, combinational, clock, macro"
    for (i = 1; i <= count; i++) {
      u = order[i]
      full += power[u, "full", "Total"]
      quarter += power[u, "quarter", "Total"]
      if (u == "in" || u == "pfb" || u == "fft") {
        front_full += power[u, "full", "Total"]
        front_quarter += power[u, "quarter", "Total"]
      }
      printf "   %-10s %9.3f %9.3f %6.3f   %.3f, %.3f, %.3f, %.3f\n", "bmcd_" u,
        power[u, "full", "Total"], power[u, "quarter", "Total"],
        power[u, "quarter", "Total"] / power[u, "full", "Total"],
        power[u, "quarter", "Sequential"], power[u, "quarter", "Combinational"],
        power[u, "quarter", "Clock"], power[u, "quarter", "Macro"]
    }
    printf "   %-10s %9.3f %9.3f %6.3f\n", "front end", front_full, front_quarter,
      front_quarter / front_full
    printf "   %-10s %9.3f %9.3f %6.3f\n", "block", full, quarter, quarter / full
    printf "MEASURE power_full_load_mw %.3f\n", full
    printf "MEASURE power_quarter_load_mw %.3f\n", quarter
    printf "MEASURE power_ratio %.3f\n", quarter / full
    printf "MEASURE power_front_end_share %.3f\n", front_full / full
    if (quarter / full > limit) {
      printf "power: dynamic power at 25%% occupancy is above %s of full load\n", limit
      exit 3
    }
  }' "$out/units.power"
