#!/usr/bin/env bash
# Cells and flops per unit of the large build, from a hierarchical synthesis
set -euo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
out="${1:-$root/build/area}"
mkdir -p "$out"
out="$(cd "$out" && pwd)"
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts}"

fail() {
  echo "area: $*" >&2
  exit 1
}

# The flow's synthesis with every module kept (a minimum keep size of 0), so the
# statistics stay per module. Module boundaries block constant propagation and
# the removal of unused outputs, so the total comes out above the flat
# synthesis of make synth.
flow=(make -f "$FLOW_HOME/Makefile" --no-print-directory DESIGN_CONFIG="$root/syn/config.mk"
  NVR_ROOT="$root" NVR_BUILD=large DESIGN_NAME=nvr_top WORK_HOME="$out"
  FLOW_VARIANT=area_large SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=0 NUM_CORES=1)
if ! (cd "$out" && "${flow[@]}" synth > "$out/synth.log" 2>&1); then
  tail -n 20 "$out/synth.log"
  fail "synthesis failed, see $out/synth.log"
fi
reports="$(cd "$out" && "${flow[@]}" print-REPORTS_DIR 2>/dev/null | sed -n 's/^REPORTS_DIR: //p')"
stat="$reports/synth_stat.txt"
[ -s "$stat" ] || fail "no synthesis statistics"

# Cells and flops of every module with its submodules, summed per unit of
# nvr_top and per kind of block inside each unit
python3 - "$stat" > "$out/area.txt" <<'EOF_PY' || fail "statistics not parsed, see $stat"
import re
import sys
from collections import defaultdict

sections = {}
name = None
for line in open(sys.argv[1]):
    header = re.match(r"^=== (.+) ===$", line.strip())
    if header:
        name = header.group(1).lstrip("\\")
        sections[name] = [] if name != "design hierarchy" else None
        continue
    row = re.match(r"^\s+(\d+)\s+\S+\s+(\S+)$", line)
    if row and name and sections.get(name) is not None:
        sections[name].append((int(row.group(1)), row.group(2).lstrip("\\")))
sections.pop("design hierarchy", None)
if "nvr_top" not in sections:
    sys.exit("no statistics of nvr_top")

totals = {}
def total(module):
    if module not in totals:
        cells = flops = 0
        for count, kind in sections[module]:
            if kind in sections:
                sub_cells, sub_flops = total(kind)
                cells += count * sub_cells
                flops += count * sub_flops
            elif kind.endswith("_ASAP7_75t_R"):
                cells += count
                if kind.startswith(("DFF", "ASYNC_DFF", "DHL", "DLL")):
                    flops += count
        totals[module] = (cells, flops)
    return totals[module]

def base(module):
    return module.split("$")[0]

def children(module):
    group = defaultdict(lambda: [0, 0, 0])
    own_cells = own_flops = 0
    for count, kind in sections[module]:
        if kind in sections:
            cells, flops = total(kind)
            entry = group[base(kind)]
            entry[0] += count
            entry[1] += count * cells
            entry[2] += count * flops
        elif kind.endswith("_ASAP7_75t_R"):
            own_cells += count
            if kind.startswith(("DFF", "ASYNC_DFF", "DHL", "DLL")):
                own_flops += count
    return group, own_cells, own_flops

cells, flops = total("nvr_top")
units, glue_cells, glue_flops = children("nvr_top")
print(f"{'unit':<24}{'cells':>9}{'flops':>8}")
for unit, (count, unit_cells, unit_flops) in sorted(units.items(), key=lambda item: -item[1][1]):
    print(f"{unit:<24}{unit_cells:>9}{unit_flops:>8}")
print(f"{'nvr_top glue':<24}{glue_cells:>9}{glue_flops:>8}")
print(f"{'total':<24}{cells:>9}{flops:>8}")

print()
print(f"{'block':<30}{'count':>6}{'cells':>9}{'flops':>8}{'cells each':>12}")
def tree(parents, depth, rows):
    group = defaultdict(list)
    for multiplier, module in parents:
        for number, kind in sections[module]:
            if kind in sections:
                group[base(kind)].append((multiplier * number, kind))
    for block in sorted(group):
        instances = sum(number for number, _ in group[block])
        block_cells = sum(number * total(kind)[0] for number, kind in group[block])
        block_flops = sum(number * total(kind)[1] for number, kind in group[block])
        rows.append((depth, block, instances, block_cells, block_flops))
        tree(group[block], depth + 1, rows)

rows = []
tree([(1, "nvr_top")], 0, rows)
for depth, block, count, block_cells, block_flops in rows:
    label = "  " * depth + block
    print(f"{label:<30}{count:>6}{block_cells:>9}{block_flops:>8}{block_cells // count:>12}")
EOF_PY
cat "$out/area.txt"
