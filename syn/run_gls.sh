#!/usr/bin/env bash
# Gate-level checks of the synthesized small build: reset from X in Icarus
set -euo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
out="${1:-$root/build/gls}"
mkdir -p "$out"
out="$(cd "$out" && pwd)"
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts}"
cells="$FLOW_HOME/platforms/asap7/verilog/stdcell"
flow=(make -f "$FLOW_HOME/Makefile" --no-print-directory DESIGN_CONFIG="$root/syn/config.mk"
  NVR_ROOT="$root" NVR_BUILD=small DESIGN_NAME=nvr_top WORK_HOME="$out")

fail() {
  echo "run_gls: $*" >&2
  exit 1
}

# Synthesis of the small build, the same netlist the layout flow starts from
if ! (cd "$out" && "${flow[@]}" synth > "$out/synth.log" 2>&1); then
  tail -n 20 "$out/synth.log"
  fail "synthesis failed, see $out/synth.log"
fi
netlist="$(cd "$out" && "${flow[@]}" print-RESULTS_DIR 2>/dev/null | sed -n 's/^RESULTS_DIR: //p')/1_2_yosys.v"
[ -s "$netlist" ] || fail "no synthesized netlist"

# Reset from X in Icarus with the platform's cell models. The cell models use
# specify constructs that Icarus skips with a 'sorry' note, which is harmless
# for a zero-delay run.
iverilog -g2012 -o "$out/reset.vvp" -s nvr_gls_reset_tb "$root/dv/gls/nvr_gls_reset_tb.sv" \
  "$netlist" "$cells"/*RVT*.v "$cells/empty.v" > "$out/reset_build.log" 2>&1 ||
  fail "Icarus build failed, see $out/reset_build.log"
vvp -n "$out/reset.vvp" > "$out/reset.log" 2>&1 || true
grep -q '^TEST gls_reset PASSED' "$out/reset.log" || fail "reset check failed, see $out/reset.log"
echo "gls_reset passed"

# The top-level test on the netlist needs the testbench without its internal
# trace taps, which is not written yet.
fail "top-level test on the netlist not built"
