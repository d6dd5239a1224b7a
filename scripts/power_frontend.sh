#!/usr/bin/env bash
# Front-end synthesis with simulated activity
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD_DIR:-$root/build}/frontend_power
mkdir -p "$build"
export TMPDIR=/tmp
status=0

# Build the bench, run its check, then run it again to dump the window
BUILD_DIR=$build JOBS=2 "$root/scripts/run_tests.sh" power/frontend || exit 1
echo "== dump activity"
(cd "$root" && "$build/power_frontend/obj/Vtb_bmcd_power_frontend" +seed=11 \
  +vcd="$build/frontend_rtl.vcd" >"$build/dump.log" 2>&1) && grep -q "TEST PASSED" "$build/dump.log" || {
  echo "   dump FAILED (see $build/dump.log)"
  exit 1
}

# Join generate scopes to their child ("g_word[3]" and "gate" become
# "g_word[3].gate"), which is how the netlist names instances. Without this the
# clock-gate cells go unannotated and their clocks count as free running.
awk '/^\$enddefinitions/ {body = 1}
     !body && $1 == "$scope" {
       name = (pending[depth] != "") ? pending[depth] "." $3 : $3
       depth++
       pending[depth] = ($3 ~ /^g_/) ? name : ""
       if (pending[depth] == "") print " $scope module " name " $end"
       next
     }
     !body && $1 == "$upscope" {if (pending[depth] == "") print; depth--; next}
     !body && $1 == "$var" && pending[depth] != "" {$5 = pending[depth] "." $5}
     {print}' "$build/frontend_rtl.vcd" >"$build/frontend.vcd" || exit 1

# Synthesize each unit, two at a time
run_unit() {
  SYNTH_DIR=$build/synth ACTIVITY_SCOPE=tb_bmcd_power_frontend/$2 \
    "$root/scripts/synth.sh" "$root/rtl/bmcd_s.f" "bmcd_$1" "$build/frontend.vcd" >"$build/$1.log" 2>&1
  echo "$?" >"$build/$1.rc"
}
echo "== synthesize bmcd_in, bmcd_pfb and bmcd_fft"
run_unit pfb filter_bank &
run_unit in beam_input
run_unit fft transform
wait

# Collect the figures
total=0
for unit in in pfb fft; do
  log=$build/$unit.log
  sta_log=$build/synth/bmcd_$unit/sta.log
  rc=$(cat "$build/$unit.rc")
  slack=$(awk '/^MEASURE .*_worst_setup_slack_ps/ {print $3}' "$log")
  power=$(awk '/^MEASURE .*_power_w/ {printf "%.3f", $3 * 1000}' "$log")
  area=$(awk '$1 == "total" && NF == 2 {print $2}' "$log")
  annotated=$(awk '/^Annotated/ {print $2}' "$sta_log" 2>/dev/null)
  if [ "$rc" != 0 ] || [ -z "$slack" ] || [ -z "$power" ] || [ -z "$area" ] || [ -z "$annotated" ]; then
    echo "bmcd_$unit: synthesis FAILED or a figure is missing (exit $rc, see $log)"
    tail -5 "$log"
    status=1
  fi
  if grep -q "differs from SDC clock period" "$sta_log" 2>/dev/null; then
    echo "bmcd_$unit: simulated clock period does not match the SDC"
    status=1
  fi
  echo "bmcd_$unit: $annotated pins annotated from the simulation"
  echo "MEASURE bmcd_${unit}_worst_setup_slack_ps ${slack:-none}"
  echo "MEASURE bmcd_${unit}_area_um2 ${area:-none}"
  echo "MEASURE bmcd_${unit}_power_mw ${power:-none}"
  total=$(awk -v a="$total" -v b="${power:-0}" 'BEGIN {printf "%.3f", a + b}')
done
echo "MEASURE frontend_power_mw $total"
exit $status
