#!/usr/bin/env bash
# Gate-level checks of the synthesized small build
set -uo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
out="${1:-$root/build/gls}"
mkdir -p "$out"
out="$(cd "$out" && pwd)"
jobs="${JOBS:-2}"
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
  echo "FAIL gls_reset: no netlist"
  echo "FAIL gls_soft_start_regulates: no netlist"
  fail "synthesis failed, see $out/synth.log"
fi
netlist="$(cd "$out" && "${flow[@]}" print-RESULTS_DIR 2>/dev/null | sed -n 's/^RESULTS_DIR: //p')/1_2_yosys.v"
if [ ! -s "$netlist" ]; then
  echo "FAIL gls_reset: no netlist"
  echo "FAIL gls_soft_start_regulates: no netlist"
  fail "no synthesized netlist"
fi
failed=0

# Reset from X in Icarus with the platform's cell models. The cell models use
# specify constructs that Icarus skips with a 'sorry' note, which is harmless
# for a zero-delay run.
reset_check() {
  rm -f "$out/reset.vvp" "$out/reset.log"
  iverilog -g2012 -o "$out/reset.vvp" -s nvr_gls_reset_tb "$root/dv/gls/nvr_gls_reset_tb.sv" \
    "$netlist" "$cells"/*RVT*.v "$cells/empty.v" > "$out/reset_build.log" 2>&1 || {
    echo "Icarus build failed, see $out/reset_build.log"
    return 1
  }
  vvp -n "$out/reset.vvp" > "$out/reset.log" 2>&1
  grep -q '^TEST gls_reset PASSED' "$out/reset.log" || {
    echo "see $out/reset.log"
    return 1
  }
}

if reset_check; then
  echo "PASS gls_reset"
else
  echo "FAIL gls_reset"
  failed=1
fi

# Soft start and regulation on the plant, with the top-level testbench around
# the netlist. NVR_GLS ties off the internal trace taps and drops the tests
# that read internal nets, and the cover points, which are bound to internal
# nets, stay out of the build. The test is judged at the ports only (the
# plant's output window and mean, the rail state over APB, the PWM and latency
# monitors) and gets no model comparison, because the trace for the model
# needs internal nets. Only packages come from rtl/, and no library path is
# given, so a cell missing from the models stops the build instead of pulling
# in RTL.
top_check() {
  local test=soft_start_regulates
  local bench="$out/top"
  local sources=("$root"/rtl/nvr_pkg.sv)
  local package
  for package in "$root"/rtl/*_pkg.sv; do
    [ "$package" = "$root/rtl/nvr_pkg.sv" ] || sources+=("$package")
  done
  sources+=("$root/dv/tb/nvr_tb_pkg.sv")
  local file
  for file in "$root"/dv/tb/nvr_tb_*.sv; do
    case "$file" in
      */nvr_tb_pkg.sv | */nvr_tb_cover.sv) ;;
      *) sources+=("$file") ;;
    esac
  done
  sources+=("$root/dv/tb/nvr_tb.sv" "$netlist")

  # Verilator runs the platform's flop primitive out of order, so a flop fed straight from
  # another flop with logic in front of it takes the new value at the same edge. The flops come
  # from our own edge-triggered model and the gates from the platform.
  for file in "$cells"/*RVT*.v; do
    case "$file" in
      *_SEQ_*) ;;
      *) sources+=("$file") ;;
    esac
  done
  sources+=("$root/dv/gls/nvr_gls_flops.v" "$cells/empty.v")

  rm -rf "$bench"
  mkdir -p "$bench/runs"
  local start=$SECONDS
  # The netlist turns into far more C++ than the RTL, so it is compiled at -O0
  verilator --binary --timing --assert -O2 -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN \
    --x-initial unique --x-assign unique --timescale 1ps/1ps \
    +define+NVR_GLS -GNUM_RAILS=1 -GNUM_PHASES=4 \
    --top-module nvr_tb -Mdir "$bench" -o nvr_tb -j "$jobs" -CFLAGS -O0 --output-split 20000 \
    -I"$root/dv/tb" -I"$root/dv/tests" -I"$root/rtl" \
    "${sources[@]}" > "$bench/build.log" 2>&1 || {
    echo "Verilator build failed, see $bench/build.log"
    return 1
  }
  echo "testbench built in $((SECONDS - start)) s"

  # Flops without reset start from random values, seed 1 as in the RTL run
  start=$SECONDS
  (cd "$bench/runs" && "$bench/nvr_tb" "+TEST=$test" "+COEF=$root/dv/tests/cases/coef_default.txt" \
    "+CASES=$root/dv/tests/cases" +MAX_CYCLES=1500000 +verilator+rand+reset+2 +verilator+seed+1) \
    > "$bench/runs/$test.log" 2>&1
  local status=$?
  echo "test ran in $((SECONDS - start)) s"
  grep -E '^(ERROR|rail|TEST)' "$bench/runs/$test.log" | head -n 20
  [ $status -eq 0 ] && grep -q "^TEST $test PASSED" "$bench/runs/$test.log" || {
    echo "see $bench/runs/$test.log"
    return 1
  }
}

if top_check; then
  echo "PASS gls_soft_start_regulates"
else
  echo "FAIL gls_soft_start_regulates"
  failed=1
fi

[ $failed -eq 0 ] || fail "gate-level checks failed"
echo "gate-level checks passed"
