#!/usr/bin/env bash
# Lay out the small build with the OpenROAD flow on ASAP7 and check each layout: the regulator unit
# by unit, or with NVR_DESIGN=dpc the whole DPC
set -euo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
out="${1:-$root/build/pnr}"
mkdir -p "$out"
out="$(cd "$out" && pwd)"
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts}"
case "${NVR_DESIGN:-nvr}" in
  nvr) config=config.mk default_units="nvr_ctrl nvr_sense nvr_comp nvr_share nvr_phase nvr_dpwm nvr_prot nvr_sync" ;;
  dpc) config=dpc_config.mk default_units="nvr_dpc_top" ;;
  *)
    echo "run_pnr: unknown design ${NVR_DESIGN}" >&2
    exit 1
    ;;
esac
read -r -a units <<< "${NVR_PNR_UNITS:-$default_units}"
cores="${NUM_CORES:-$(nproc)}"

for unit in "${units[@]}"; do
  flow=(make -f "$FLOW_HOME/Makefile" --no-print-directory DESIGN_CONFIG="$root/syn/$config"
    NVR_ROOT="$root" NVR_BUILD=small DESIGN_NAME="$unit" WORK_HOME="$out" NUM_CORES="$cores")
  check="$out/$unit.check.log"
  rm -f "$check"

  # Layout
  echo "pnr: $unit"
  if ! (cd "$out" && "${flow[@]}" > "$out/$unit.flow.log" 2>&1); then
    echo "flow failed, see $out/$unit.flow.log" > "$check"
    continue
  fi

  # Post-layout check
  flow_var() {
    (cd "$out" && "${flow[@]}" "print-$1" 2>/dev/null) | sed -n "s/^$1: //p"
  }
  results="$(flow_var RESULTS_DIR)"
  reports="$(flow_var REPORTS_DIR)"
  ODB="$results/6_final.odb" SDC="$results/6_final.sdc" SPEF="$results/6_final.spef" \
    WC_LIBS="$(flow_var WC_LIB_FILES)" BC_LIBS="$(flow_var BC_LIB_FILES)" REPORT_DIR="$reports" \
    openroad -no_init -no_splash -exit "$root/syn/pnr_sta.tcl" > "$check" 2>&1 ||
    echo "check failed" >> "$check"

  # Router violations, one 'violation type' entry each
  if [ -f "$reports/5_route_drc.rpt" ]; then
    echo "drc $(grep -c 'violation type' "$reports/5_route_drc.rpt" || true)" >> "$check"
  else
    echo "drc report missing" >> "$check"
  fi
done

python3 "$root/syn/pnr_report.py" "$out" "${units[@]}"
