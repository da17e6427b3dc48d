#!/usr/bin/env bash
# Build and run the nvr_comp and nvr_dpwm unit testbenches
set -u
export PYTHONDONTWRITEBYTECODE=1

# Coverage build in its own object folder, one .coverage.dat per run
coverage=0
obj=obj
cover_flags=""
args=()
for arg in "$@"; do
  if [ "$arg" = --coverage ]; then
    coverage=1
    obj=obj_coverage
    cover_flags="--coverage-line --coverage-user"
  else
    args+=("$arg")
  fi
done
set -- "${args[@]}"
cover_file() {
  if [ "$coverage" -eq 1 ]; then
    echo "+verilator+coverage+file+$1.coverage.dat"
  fi
}

if [ $# -lt 1 ] || [ $# -gt 2 ]; then
  echo "usage: $0 <build_dir> [comp|dpwm] [--coverage]"
  exit 2
fi
only=${2:-all}
build=$(mkdir -p "$1" && cd "$1" && pwd)
unit=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$unit/../.." && pwd)
jobs=2

# Registers without a reset start from random values, from a fixed seed
random_init="+verilator+rand+reset+2 +verilator+seed+1"

# Shared package first, then any unit packages, then the unit and its submodules by name
packages="$root/rtl/nvr_pkg.sv $(ls "$root"/rtl/nvr_*_pkg.sv 2>/dev/null | tr '\n' ' ')"
verilate() {
  local name=$1
  local top=$2
  shift 2
  verilator --binary --timing -j "$jobs" -Wno-fatal -Wno-lint -Wno-style \
    --assert -O2 -CFLAGS -O2 --x-initial unique --x-assign unique $cover_flags \
    -y "$root/rtl" --top-module "$top" --Mdir "$build/$name/$obj" \
    $packages "$@" > "$build/$name/build.log" 2>&1
}

passed=0
failed=0
record() {
  local line
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$1" | tail -1)
  if [ -z "$line" ]; then
    echo "$2: no result line"
    failed=$((failed + 1))
    return
  fi
  echo "$2: $line"
  passed=$((passed + $(echo "$line" | awk '{print $1}')))
  failed=$((failed + $(echo "$line" | awk '{print $3}')))
}

# Compensator
mkdir -p "$build/comp"
if [ "$only" = dpwm ]; then
  :
elif ! python3 "$unit/comp/gen_comp_vectors.py" "$build/comp" > "$build/comp/vectors.log" 2>&1; then
  echo "comp: vector generation failed, see $build/comp/vectors.log"
  failed=$((failed + 1))
elif ! verilate comp nvr_comp_tb "$root/rtl/nvr_comp.sv" "$unit/comp/nvr_comp_tb.sv"; then
  echo "comp: build failed, see $build/comp/build.log"
  failed=$((failed + 1))
else
  for run in busy idle; do
    "$build/comp/$obj/Vnvr_comp_tb" $random_init $(cover_file "$build/comp/$run") +stim="$build/comp/comp_$run.stim" +expect="$build/comp/comp_$run.exp" \
      +log="$build/comp/rail0_$run.log" > "$build/comp/$run.log" 2>&1
    grep MISMATCH "$build/comp/$run.log" | head -10
    record "$build/comp/$run.log" "comp $run"
  done
  if [ -s "$build/comp/rail0_busy.log" ] && cmp -s "$build/comp/rail0_busy.log" "$build/comp/rail0_idle.log"; then
    echo "comp: rail 0 duties identical with rail 1 busy and idle"
    passed=$((passed + 1))
  else
    echo "comp: rail 0 duties differ with rail 1 busy and idle"
    failed=$((failed + 1))
  fi
fi

# Modulators
mkdir -p "$build/dpwm"
if [ "$only" = comp ]; then
  :
elif ! verilate dpwm nvr_dpwm_tb "$root/rtl/nvr_dpwm.sv" "$unit/dpwm/nvr_dpwm_tb.sv"; then
  echo "dpwm: build failed, see $build/dpwm/build.log"
  failed=$((failed + 1))
else
  if "$build/dpwm/$obj/Vnvr_dpwm_tb" $random_init $(cover_file "$build/dpwm/run") +log="$build/dpwm/edges.log" > "$build/dpwm/sim.log" 2>&1; then
    python3 "$unit/dpwm/check_dpwm.py" "$build/dpwm/edges.log" > "$build/dpwm/run.log" 2>&1
    grep MISMATCH "$build/dpwm/run.log" | head -20
    record "$build/dpwm/run.log" "dpwm"
  else
    echo "dpwm: simulation failed, see $build/dpwm/sim.log"
    failed=$((failed + 1))
  fi
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
