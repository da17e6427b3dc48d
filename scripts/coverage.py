#!/usr/bin/env python3
"""Merge Verilator coverage of the test set and judge it against the coverage mark."""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
RTL = ROOT / "rtl"
COVER_FILE = ROOT / "dv" / "tb" / "nvr_tb_cover.sv"
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"
MARK = 90.0
UNITS = ("nvr_comp", "nvr_ctrl", "nvr_dpwm", "nvr_phase", "nvr_prot", "nvr_sense", "nvr_share",
         "nvr_sync", "nvr_top", "nvr_pkg")

# Every part of the test set must leave coverage data
REQUIRED = {
    "top-level large build": "top/runs/*.large.coverage.dat",
    "top-level small build": "top/runs/*.small.coverage.dat",
    "nvr_comp unit bench": "unit/comp/*.coverage.dat",
    "nvr_dpwm unit bench": "unit/dpwm/*.coverage.dat",
}

INFO_RECORD = re.compile(r"^(TN|SF|DA|BRDA|BRF|BRH|LF|LH|FN|FNDA|FNF|FNH):(.*)$")


class Failure(Exception):
    pass


def parse_point(line):
    """One 'C' line of a SystemC::Coverage-3 file as its key fields and count."""
    match = re.match(r"^C '(.*)' (\d+)$", line)
    if not match:
        raise Failure(f"unparsed coverage line: {line[:120]}")
    fields = {}
    for item in match.group(1).split("\x01")[1:]:
        key, _, value = item.partition("\x02")
        fields[key] = value
    return fields, int(match.group(2))


def point_key(fields):
    return "".join(f"\x01{key}\x02{value}" for key, value in fields.items())


def read_points(path):
    points = []
    for line in path.read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        points.append(parse_point(line))
    return points


def run_tool(arguments):
    result = subprocess.run(["verilator_coverage"] + arguments, capture_output=True, text=True)
    if result.returncode != 0:
        raise Failure("verilator_coverage " + " ".join(arguments[:3]) + " failed: " +
                      (result.stderr or result.stdout).strip()[:500])


def collect(folder):
    """Every coverage file of the set, and no test log without one."""
    files = []
    for name, pattern in REQUIRED.items():
        found = sorted(folder.glob(pattern))
        if not found:
            raise Failure(f"no coverage data for the {name} ({pattern})")
        files += found
    runs = folder / "top" / "runs"
    for log in sorted(runs.glob("*.log")):
        if log.name.endswith(".model.log"):
            continue
        data = runs / (log.name[:-len(".log")] + ".coverage.dat")
        if not data.exists():
            raise Failure(f"test {log.stem} left no coverage data")
    return files


def design_points(merged, out):
    """RTL points without instance and parameter set, so a point is hit when any copy reaches it."""
    counts = defaultdict(int)
    for fields, count in read_points(merged):
        source = Path(fields.get("f", ""))
        if fields.get("t") not in ("line", "branch"):
            continue
        if source.resolve().parent != RTL.resolve():
            continue
        fields.pop("h", None)
        fields.pop("page", None)
        fields["f"] = str(source.resolve().relative_to(ROOT))
        counts[point_key(fields)] += count
    if not counts:
        raise Failure("no RTL line or branch point in the merged data")
    with open(out, "w") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for key, count in sorted(counts.items()):
            handle.write(f"C '{key}' {count}\n")


def read_info(path, kind):
    """Per file, the line records (DA) or branch records (BRDA) of an lcov file."""
    if not path.exists():
        raise Failure(f"missing report {path.name}")
    records = defaultdict(list)
    source = None
    for line in path.read_text().splitlines():
        if line == "end_of_record":
            source = None
            continue
        match = INFO_RECORD.match(line)
        if not match:
            raise Failure(f"unparsed line in {path.name}: {line[:120]}")
        tag, value = match.groups()
        if tag == "SF":
            source = value
        elif tag == "DA" and kind == "line":
            number, count = value.split(",")[:2]
            records[source].append((int(number), int(count)))
        elif tag == "BRDA" and kind == "branch":
            number, _block, _branch, count = value.split(",")
            records[source].append((int(number), 0 if count == "-" else int(count)))
    if not records:
        raise Failure(f"no {kind} records in {path.name}")
    return records


def region_lines(lines, start):
    """Line numbers from each opening line equal to start through its matching `endif."""
    found = set()
    for index, text in enumerate(lines):
        if text.strip() != start:
            continue
        depth = 0
        for inner in range(index, len(lines)):
            word = lines[inner].strip().split(" ")[0]
            if word in ("`ifdef", "`ifndef"):
                depth += 1
            elif word == "`endif":
                depth -= 1
            found.add(inner + 1)
            if depth == 0:
                break
    return found


def read_exclusions(path):
    """Per file and kind, the excluded line numbers, each entry with a reason."""
    if not path.exists():
        raise Failure(f"missing exclusion file {path.relative_to(ROOT)}")
    entries = defaultdict(set)
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = [part.strip() for part in line.split("|")]
        if len(parts) != 4 or parts[1] not in ("line", "branch", "region") or not parts[3]:
            raise Failure(f"{path.name}:{number}: expected 'file | line, branch or region | source text | reason'")
        sources = sorted(ROOT.glob(parts[0]))
        if not sources:
            raise Failure(f"{path.name}:{number}: no file {parts[0]}")
        matched = 0
        for source in sources:
            lines = source.read_text().splitlines()
            if parts[1] == "region":
                numbers = region_lines(lines, parts[2])
                kinds = ("line", "branch")
            else:
                numbers = {index + 1 for index, text in enumerate(lines) if text.strip() == parts[2]}
                kinds = (parts[1],)
            matched += len(numbers)
            for kind in kinds:
                entries[(str(source.relative_to(ROOT)), kind)] |= numbers
        if not matched:
            raise Failure(f"{path.name}:{number}: text not found in {parts[0]}: {parts[2]}")
        count += 1
    return entries, count


def unit_of(source):
    stem = Path(source).stem
    for unit in UNITS:
        if stem == unit or stem.startswith(unit + "_"):
            return unit
    return stem


def cover_points(merged):
    """Count of every cover point of the test plan, by label."""
    counts = {}
    for fields, count in read_points(merged):
        if fields.get("t") != "user":
            continue
        if Path(fields.get("f", "")).resolve() != COVER_FILE.resolve():
            continue
        name = fields.get("o", "")
        counts[name] = counts.get(name, 0) + count
    return counts


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", type=Path, help="build folder of the coverage run")
    parser.add_argument("--exclusions", type=Path, default=EXCLUSIONS)
    args = parser.parse_args()
    folder = args.folder.resolve()

    try:
        files = collect(folder)
        merged = folder / "merged.dat"
        run_tool(["--write", str(merged)] + [str(path) for path in files])
        design = folder / "design.dat"
        design_points(merged, design)
        run_tool(["--write-info", str(folder / "line.info"), str(design)])
        run_tool(["--filter-type", "branch", "--write-info", str(folder / "branch.info"), str(design)])
        lines = read_info(folder / "line.info", "line")
        branches = read_info(folder / "branch.info", "branch")
        excluded, exclusion_count = read_exclusions(args.exclusions)
        covers = cover_points(merged)
    except Failure as error:
        print(f"coverage: {error}")
        print("coverage FAILED")
        return 1

    print(f"{len(files)} coverage files merged into {merged.relative_to(folder)}")

    dropped = {"line": 0, "branch": 0}

    # Figures per unit
    totals = defaultdict(lambda: [0, 0, 0, 0])
    missed = []
    for kind, records, offset in (("line", lines, 0), ("branch", branches, 2)):
        for source, entries in records.items():
            for number, count in entries:
                if number in excluded[(source, kind)]:
                    dropped[kind] += 1
                    continue
                unit = unit_of(source)
                totals[unit][offset] += 1
                totals[unit][offset + 1] += count > 0
                if count == 0:
                    missed.append(f"{source}:{number} {kind}")
    (folder / "uncovered.txt").write_text("".join(line + "\n" for line in sorted(set(missed))))
    failed = []
    print(f"{'unit':<12}{'lines':>16}{'':>9}{'branches':>16}")
    line_total = [0, 0]
    branch_total = [0, 0]
    for unit in sorted(totals):
        line_found, line_hit, branch_found, branch_hit = totals[unit]
        line_total[0] += line_found
        line_total[1] += line_hit
        branch_total[0] += branch_found
        branch_total[1] += branch_hit
        print(f"{unit:<12}{line_hit:>8}/{line_found:<7}{percent(line_hit, line_found):>6.1f}%"
              f"{branch_hit:>8}/{branch_found:<7}{percent(branch_hit, branch_found):>6.1f}%")
        for name, hit, found in (("line", line_hit, line_found), ("branch", branch_hit, branch_found)):
            if percent(hit, found) < MARK:
                failed.append(f"{unit} {name} coverage {percent(hit, found):.1f}% under {MARK:.0f}%")
    line_figure = percent(line_total[1], line_total[0])
    branch_figure = percent(branch_total[1], branch_total[0])
    print(f"{'total':<12}{line_total[1]:>8}/{line_total[0]:<7}{line_figure:>6.1f}%"
          f"{branch_total[1]:>8}/{branch_total[0]:<7}{branch_figure:>6.1f}%")
    print(f"{exclusion_count} exclusions drop {dropped['line']} lines and {dropped['branch']} branches")
    if line_figure < MARK:
        failed.append(f"line coverage {line_figure:.1f}% under {MARK:.0f}%")
    if branch_figure < MARK:
        failed.append(f"branch coverage {branch_figure:.1f}% under {MARK:.0f}%")

    # Cover points
    declared = re.findall(r"^\s*(c_\w+)\s*:", COVER_FILE.read_text(), re.MULTILINE)
    if not covers:
        failed.append("no cover point in the merged data")
    for name in sorted(covers):
        print(f"cover {name:<40}{covers[name]:>10}")
        if covers[name] == 0:
            failed.append(f"cover point {name} missed")
    for name in declared:
        if name not in covers:
            failed.append(f"cover point {name} has no data")

    for line in failed:
        print(f"coverage: {line}")
    print("coverage FAILED" if failed else "coverage PASSED")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
