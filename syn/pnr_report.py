#!/usr/bin/env python3
"""Summarize the layouts and fail on a miss, a missing or repeated figure, or an error line."""

import re
import sys
from pathlib import Path

# 600 MHz, the only clock of the design and of its generated clocks
CLOCK_PERIOD_PS = 1667.0

SLACK = r"(-?[\d.]+|none)"
PATTERNS = {
    "cells": re.compile(r"^cells (\d+)$"),
    "area": re.compile(r"^area ([\d.]+)$"),
    "ports": re.compile(r"^port delays missing (\d+)$"),
    "endpoints": re.compile(r"^endpoints (\d+)$"),
    "untimed": re.compile(r"^untimed endpoints setup (\d+) hold (\d+)$"),
    "unclocked": re.compile(r"^unclocked (\d+)$"),
    "loops": re.compile(r"^loops (\d+)$"),
    "generated": re.compile(r"^generated clocks unreachable (\d+)$"),
    "parasitics WC": re.compile(r"^parasitics WC missing (\d+)$"),
    "parasitics BC": re.compile(r"^parasitics BC missing (\d+)$"),
    "WC": re.compile(rf"^corner WC setup {SLACK} hold {SLACK}$"),
    "BC": re.compile(rf"^corner BC setup {SLACK} hold {SLACK}$"),
    "unrouted": re.compile(r"^unrouted (\d+)$"),
    "drc": re.compile(r"^drc (\d+)$"),
    "done": re.compile(r"^check done$"),
}
CLOCK = re.compile(r"^clock (\S+) period ([\d.]+)$")
ERROR = re.compile(r"^(Error|\[ERROR|check failed|flow failed|drc report missing)")


def read_unit(path):
    """Figures of one check log, and every reason it cannot pass as read."""
    if not path.is_file():
        return None, [f"no check log {path.name}"]
    figures = {}
    clocks = []
    problems = []
    for line in path.read_text().splitlines():
        line = line.strip()
        if ERROR.match(line):
            problems.append(line)
            continue
        match = CLOCK.match(line)
        if match:
            clocks.append((match.group(1), float(match.group(2))))
            continue
        for key, pattern in PATTERNS.items():
            match = pattern.match(line)
            if match:
                if key in figures:
                    problems.append(f"{key} given twice")
                figures[key] = match.groups()
    problems += [f"{key} missing" for key in PATTERNS if key not in figures]
    if not clocks:
        problems.append("no clock")
    problems += [f"clock {name} period {period}" for name, period in clocks
                 if period != CLOCK_PERIOD_PS]
    return figures, problems


def slack(value):
    return None if value == "none" else float(value)


def misses(figures):
    found = []
    if int(figures["ports"][0]):
        found.append("port delays")
    if int(figures["endpoints"][0]) == 0:
        found.append("no endpoints")
    if any(int(count) for count in figures["untimed"]):
        found.append("untimed endpoints")
    for key in ("unclocked", "loops", "generated"):
        if int(figures[key][0]):
            found.append(key)
    for corner in ("WC", "BC"):
        if int(figures[f"parasitics {corner}"][0]):
            found.append(f"{corner} parasitics")
        for check, value in zip(("setup", "hold"), figures[corner]):
            if slack(value) is None:
                found.append(f"{corner} {check} untimed")
            elif slack(value) < 0:
                found.append(f"{corner} {check}")
    if int(figures["drc"][0]):
        found.append("drc")
    if int(figures["unrouted"][0]):
        found.append("unrouted")
    return found


def main():
    out = Path(sys.argv[1])
    units = sys.argv[2:]
    if not units:
        print("no layout to check")
        return 1
    failed = 0
    print(f"{'unit':12} {'cells':>7} {'area um2':>9} {'WC setup':>9} {'WC hold':>8} "
          f"{'BC setup':>9} {'BC hold':>8} {'DRC':>4} {'unrouted':>8}  result")
    for unit in units:
        figures, problems = read_unit(out / f"{unit}.check.log")
        if problems:
            failed += 1
            print(f"{unit:12} FAIL: {', '.join(problems)}")
            continue
        found = misses(figures)
        failed += bool(found)
        corners = [value for corner in ("WC", "BC") for value in figures[corner]]
        print(f"{unit:12} {int(figures['cells'][0]):7d} {float(figures['area'][0]):9.1f} "
              f"{corners[0]:>9} {corners[1]:>8} {corners[2]:>9} {corners[3]:>8} "
              f"{int(figures['drc'][0]):4d} {int(figures['unrouted'][0]):8d}  "
              f"{'FAIL ' + ', '.join(found) if found else 'pass'}")
    print(f"{len(units) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
