#!/usr/bin/env bash
# Synthesize the large build of the regulator or, with NVR_DESIGN=dpc, of the DPC, and time it
# at both corners
set -euo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
out="${1:-$root/build/synth}"
mkdir -p "$out"
out="$(cd "$out" && pwd)"
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts}"
case "${NVR_DESIGN:-nvr}" in
  nvr) config=config.mk top=nvr_top sdc=constraints.sdc ;;
  dpc) config=dpc_config.mk top=nvr_dpc_top sdc=dpc_constraints.sdc ;;
  *)
    echo "run_synth: unknown design ${NVR_DESIGN}" >&2
    exit 1
    ;;
esac
flow=(make -f "$FLOW_HOME/Makefile" --no-print-directory
  DESIGN_CONFIG="$root/syn/$config" NVR_ROOT="$root" WORK_HOME="$out")

fail() {
  echo "run_synth: $*" >&2
  exit 1
}

# Synthesis
cd "$out"
if ! "${flow[@]}" synth > "$out/synth.log" 2>&1; then
  tail -n 20 "$out/synth.log"
  fail "synthesis failed, see $out/synth.log"
fi

# Flow outputs and corner libraries
flow_var() {
  "${flow[@]}" "print-$1" 2>/dev/null | sed -n "s/^$1: //p"
}
results="$(flow_var RESULTS_DIR)"
reports="$(flow_var REPORTS_DIR)"
netlist="$results/1_2_yosys.v"
stat="$reports/synth_stat.txt"
slow_libs="$(flow_var WC_LIB_FILES)"
fast_libs="$(flow_var BC_LIB_FILES)"
[ -s "$netlist" ] || fail "no synthesized netlist"
[ -s "$stat" ] || fail "no synthesis statistics"
[ -n "$slow_libs" ] && [ -n "$fast_libs" ] || fail "no corner libraries"

# Static timing
sta_log="$out/sta.log"
rm -f "$sta_log" "$out/setup_paths.rpt" "$out/hold_paths.rpt"
NETLIST="$netlist" NVR_ROOT="$root" REPORT_DIR="$out" TOP="$top" SDC="$root/syn/$sdc" \
  SLOW_LIBS="$slow_libs" FAST_LIBS="$fast_libs" \
  sta -no_init -exit "$root/syn/sta.tcl" > "$sta_log" 2>&1 ||
  fail "sta failed, see $sta_log"

# Report sections
grep -q '^Error' "$sta_log" && fail "sta reported errors, see $sta_log"
for section in '^cells ' '^corner slow setup ' '^corner fast setup ' '^sta done$'; do
  grep -q "$section" "$sta_log" || fail "section '$section' missing from $sta_log"
done
for report in setup_paths.rpt hold_paths.rpt; do
  grep -q 'slack' "$out/$report" || fail "$report has no paths"
done

# Summary
grep -E 'Chip area' "$stat" | tail -n 1
grep -E '^(cells|corner) ' "$sta_log"

# Hold is only reported here. The clock is ideal before layout, and the layout flow
# repairs hold after clock tree synthesis.
awk '/^corner / && $4 < 0 { bad = 1 } END { exit bad }' "$sta_log" ||
  fail "setup not met, see $out/setup_paths.rpt"
