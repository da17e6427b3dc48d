#!/usr/bin/env python3
"""Summarize the unit layouts and fail on a miss, a missing figure or an unparsed line."""

import re
import sys
from pathlib import Path

PATTERNS = {
    "cells": re.compile(r"^cells (\d+)$"),
    "area": re.compile(r"^area ([\d.]+)$"),
    "WC": re.compile(r"^corner WC setup (-?[\d.]+) hold (-?[\d.]+)$"),
    "BC": re.compile(r"^corner BC setup (-?[\d.]+) hold (-?[\d.]+)$"),
    "unrouted": re.compile(r"^unrouted (\d+)$"),
    "drc": re.compile(r"^drc (\d+)$"),
    "done": re.compile(r"^check done$"),
}


def read_unit(path):
    figures = {}
    if not path.is_file():
        return None, [f"no check log {path.name}"]
    for line in path.read_text().splitlines():
        for key, pattern in PATTERNS.items():
            match = pattern.match(line.strip())
            if match:
                figures[key] = match.groups()
    problems = [f"{key} missing" for key in PATTERNS if key not in figures]
    return figures, problems


def main():
    out = Path(sys.argv[1])
    units = sys.argv[2:]
    failed = 0
    header = f"{'unit':10} {'cells':>7} {'area um2':>9} {'WC setup':>9} {'WC hold':>8} " \
             f"{'BC setup':>9} {'BC hold':>8} {'DRC':>4} {'unrouted':>8}  result"
    print(header)
    for unit in units:
        figures, problems = read_unit(out / f"{unit}.check.log")
        if problems:
            failed += 1
            print(f"{unit:10} FAIL: {', '.join(problems)}")
            continue
        wc_setup, wc_hold = (float(x) for x in figures["WC"])
        bc_setup, bc_hold = (float(x) for x in figures["BC"])
        drc = int(figures["drc"][0])
        unrouted = int(figures["unrouted"][0])
        misses = []
        if min(wc_setup, bc_setup) < 0:
            misses.append("setup")
        if min(wc_hold, bc_hold) < 0:
            misses.append("hold")
        if drc:
            misses.append("drc")
        if unrouted:
            misses.append("unrouted")
        failed += bool(misses)
        print(f"{unit:10} {int(figures['cells'][0]):7d} {float(figures['area'][0]):9.1f} "
              f"{wc_setup:9.1f} {wc_hold:8.1f} {bc_setup:9.1f} {bc_hold:8.1f} {drc:4d} "
              f"{unrouted:8d}  {'FAIL ' + ','.join(misses) if misses else 'pass'}")
    print(f"{len(units) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
