#!/usr/bin/env bash
# Unit layout on ASAP7
set -uo pipefail

if [ $# -lt 1 ]; then
  echo "usage: $0 UNIT [UNIT ...]" >&2
  echo "  REPORT_ONLY=1 reads the reports of finished runs again" >&2
  exit 2
fi
root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD_DIR:-$root/build}/pnr
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
export NUM_CORES=${NUM_CORES:-3}
export TMPDIR=/tmp
status=0

# Write the unit's flow configuration
configure() {
  local unit=$1 work=$2 list=$root/rtl/bmcd_s.f
  [ "$unit" = bmcd_pre ] && list=$root/rtl/bmcd_a.f
  mkdir -p "$work"
  {
    echo "export BMCD_ROOT = $root"
    echo "export DESIGN_NAME = $unit"
    echo "export VERILOG_FILES = $(grep -Ev '^\+|rtl/macros/' "$list" | sed "s#^#$root/#" | tr '\n' ' ')"
    echo "include \$(BMCD_ROOT)/syn/config.mk"
  } >"$work/config.mk"
}

# Value of one figure
figure() { awk -v key="$1" '$1 == key {print $2}' "$2"; }

# Read the figures of a finished run, fail on any that is missing or unmet
report() {
  local unit=$1 work=$2 figures=$2/figures.txt drc_report runtime key value
  make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$work/config.mk" WORK_HOME="$work" \
    RUN_SCRIPT="$root/syn/pnr_report.tcl" RUN_LOG_NAME_STEM=pnr_report run 2>&1 |
    awk '/^PNR / {$1 = ""; sub(/^ /, ""); print}' >"$figures"

  # Count router violations, the report exists only after detailed routing
  drc_report=$work/reports/asap7/bmcd/base/5_route_drc.rpt
  if [ -f "$drc_report" ]; then
    echo "drc_violations $(grep -c "violation type" "$drc_report")" >>"$figures"
  fi
  runtime=$(awk '/^real/ {print $2}' "$work/flow.log" 2>/dev/null)
  echo "runtime ${runtime:-none}" >>"$figures"
  sed "s/^/   /" "$figures"

  for key in cells area_um2 routed_nets unrouted_nets setup_ps_WC hold_ps_WC setup_ps_BC \
    hold_ps_BC drc_violations done; do
    if ! grep -q "^$key" "$figures"; then
      echo "   $unit: FAILED, no $key figure"
      return 1
    fi
  done
  if [ "$(figure unrouted_nets "$figures")" != 0 ] || [ "$(figure drc_violations "$figures")" != 0 ]; then
    echo "   $unit: FAILED, unrouted nets or DRC violations"
    return 1
  fi
  for key in setup_ps_WC hold_ps_WC setup_ps_BC hold_ps_BC; do
    value=$(figure "$key" "$figures")
    if ! awk -v s="$value" 'BEGIN {exit !(s ~ /^-?[0-9.]+$/ && s >= 0)}'; then
      echo "   $unit: FAILED, $key is $value"
      return 1
    fi
  done
  echo "   $unit: routed, no DRC violation, no negative slack"
}

for unit in "$@"; do
  work=$build/$unit
  echo "== layout $unit"
  if [ -z "${REPORT_ONLY:-}" ]; then
    configure "$unit" "$work"
    (cd "$work" && time make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$work/config.mk" \
      WORK_HOME="$work") >"$work/flow.log" 2>&1
    echo "   flow exit $? (see $work/flow.log)"
  fi
  echo "== report $unit"
  report "$unit" "$work" || status=1
done
exit $status
