#!/usr/bin/env bash
# Gate-level runs of the synthesized block
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD_DIR:-$root/build}
# GATE_BUILD=a checks the build A netlist
gate_build=${GATE_BUILD:-s}
out=$build/gate/$gate_build
netlist=$build/synth/$gate_build/bmcd_top/netlist.v
cells=${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}/platforms/asap7/verilog/stdcell
export TMPDIR=/tmp
status=0
mkdir -p "$out"

# Synthesize the build unless a netlist is there
if [ ! -f "$netlist" ]; then
  SYNTH_DIR=$build/synth/$gate_build "$root/scripts/synth.sh" "$root/rtl/bmcd_$gate_build.f" bmcd_top || exit 1
fi

# Build the Verilator bench on the netlist, with cell models from the slow-corner Liberty files
build_bench() {
  echo "== build the netlist bench"
  libs=$build/synth/$gate_build/bmcd_top/lib
  {
    for lib in "$libs"/*.lib; do
      echo "read_liberty -ignore_miss_func $lib"
    done
    echo "write_verilog -noattr $out/cells.v"
  } >"$out/cells.ys"
  yosys -q -s "$out/cells.ys" >"$out/cells.log" 2>&1 || {
    echo "   cell models FAILED (see $out/cells.log)"
    return 1
  }

  # The Liberty files give the clock gate no function, so take the model of the power bench.
  # SAIF tracing is built in for make power and costs nothing until a dump opens.
  if ! (cd "$root" && verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    -O2 --x-assign unique --x-initial unique -Irtl/common --trace-saif --trace-underscore \
    --top-module tb_bmcd_gate_top "$netlist" "$out/cells.v" dv/power/frontend/ICGx1_ASAP7_75t_R.v \
    rtl/macros/*.v -f dv/gate/files.f --Mdir "$out/obj" -o Vtb_bmcd_gate_top \
    --build-jobs "${JOBS:-2}") >"$out/build.log" 2>&1; then
    echo "   build FAILED (see $out/build.log)"
    tail -20 "$out/build.log"
    return 1
  fi
}

if [ -n "${BUILD_ONLY:-}" ]; then
  build_bench
  exit
fi

# Leave reset from unknown state in Icarus with the PDK cell models
echo "== icarus reset from X"
if ! iverilog -g2005 -o "$out/reset.vvp" -s tb_bmcd_gate_reset "$root/dv/gate/tb_bmcd_gate_reset.v" \
  "$netlist" "$cells"/*RVT*.v "$cells/empty.v" "$root"/rtl/macros/*.v >"$out/reset_build.log" 2>&1; then
  echo "   build FAILED (see $out/reset_build.log)"
  tail -10 "$out/reset_build.log"
  exit 1
fi
(cd "$root" && timeout 3600 vvp -n "$out/reset.vvp") >"$out/reset.log" 2>&1
grep -E "^(INFO|ERROR)" "$out/reset.log" | head -20 | sed 's/^/   /'
if grep -q "TEST PASSED" "$out/reset.log"; then
  echo "   passed"
else
  echo "   FAILED (see $out/reset.log)"
  status=1
fi
if [ -n "${RESET_ONLY:-}" ]; then
  exit $status
fi

build_bench || exit 1

# Run a loaded beam through the netlist and score every record
echo "== run full load on the netlist"
(cd "$root" && timeout 7200 "$out/obj/Vtb_bmcd_gate_top" +verilator+rand+reset+2 +slots=64 \
  +seed=21 +drain) >"$out/full_load.log" 2>&1
rc=$?
grep -E "^(MEASURE|ERROR)" "$out/full_load.log" | head -20 | sed 's/^/   /'
if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$out/full_load.log"; then
  echo "   passed"
else
  echo "   FAILED (exit $rc, see $out/full_load.log)"
  status=1
fi
exit $status
