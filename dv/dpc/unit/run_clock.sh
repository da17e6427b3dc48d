#!/usr/bin/env bash
# Build and run the nvr_dpc_clock unit testbench at both domain counts, with either clock gate
set -u

if [ $# -ne 1 ]; then
  echo "usage: $0 <build_dir>"
  exit 2
fi
build=$(mkdir -p "$1" && cd "$1" && pwd)
unit=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$unit/../../.." && pwd)

# Registers without a reset start from random values, from a fixed seed
random_init="+verilator+rand+reset+2 +verilator+seed+1"

# The layout flow maps the gate to the ASAP7 cell, whose test enable no other simulation reaches.
# We build that branch too, against our model of the cell, so a wrong tie of SE fails here.
configurations="clock_d4 clock_d1 clock_asap7_d4 clock_asap7_d1"

passed=0
failed=0
for name in $configurations; do
  domains=${name##*_d}
  cell=()
  if [[ $name == clock_asap7_* ]]; then
    cell=(+define+NVR_ASAP7_ICG "$unit/ICGx1_ASAP7_75t_R.sv")
  fi

  mkdir -p "$build/$name"
  if ! verilator --binary --timing -j 2 -Wno-fatal -Wno-lint -Wno-style --assert -O2 -CFLAGS -O1 \
    --timescale 1ps/1ps --x-initial unique --x-assign unique --top-module nvr_dpc_clock_tb -GNUM_DOMAINS=$domains \
    --Mdir "$build/$name/obj" "${cell[@]}" "$root/rtl/nvr_dpc_pkg.sv" "$root/rtl/nvr_dpc_clock_gate.sv" \
    "$root/rtl/nvr_dpc_clock_domain.sv" "$root/rtl/nvr_dpc_clock.sv" "$unit/nvr_dpc_clock_tb.sv" \
    > "$build/$name/build.log" 2>&1; then
    echo "$name: build failed, see $build/$name/build.log"
    failed=$((failed + 1))
    continue
  fi
  "$build/$name/obj/Vnvr_dpc_clock_tb" $random_init +seed=$domains > "$build/$name/run.log" 2>&1
  grep -E 'MISMATCH|Assertion failed|longest run' "$build/$name/run.log" | head -20
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$build/$name/run.log" | tail -1)
  if [ -z "$line" ] || grep -q 'Assertion failed' "$build/$name/run.log"; then
    echo "$name: no result line or an assertion failed, see $build/$name/run.log"
    failed=$((failed + 1))
    continue
  fi
  echo "$name: $line"
  passed=$((passed + $(echo "$line" | awk '{print $1}')))
  failed=$((failed + $(echo "$line" | awk '{print $3}')))
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
