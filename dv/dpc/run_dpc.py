#!/usr/bin/env python3
"""Build the DPC top-level testbench and run its tests."""

import argparse
import concurrent.futures
import fnmatch
import os
import subprocess
import sys
import time
from pathlib import Path

sys.dont_write_bytecode = True

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))

from run_top import Test, memory_jobs, read_times, report, test_seed, verilate, write_times  # noqa: E402

DPC = ROOT / "dv" / "dpc"
CASES = DPC / "tests" / "cases"
PI_GAINS = CASES / "pi_gains.txt"
COMPARE = DPC / "model" / "dpc_compare.py"

# NUM_DOMAINS, SENSORS_PER_DOMAIN, NUM_EVENTS, NUM_RAILS
BUILDS = {
    "large": (4, 4, 8, 2),
    "small": (1, 2, 8, 1),
}
BOTH = ("large", "small")

# A recording made by one run and replayed by later ones, in the run folder
RECORDING = "+RECORD={runs}/isolation.{build}.stimulus"
REPLAY = "+REPLAY={runs}/isolation.{build}.stimulus"

# Every test, in the order they are listed
TESTS = [
    Test("register_reset_values", BOTH, model=True),
    Test("register_access_types", BOTH, model=True),
    Test("refused_accesses", BOTH, model=True),
    Test("reset_alone", BOTH, model=True),
    Test("reset_mid_traffic", BOTH, model=True),
    Test("access_after_reset", BOTH, model=True),
    Test("short_reset_enabled", BOTH, model=True),
    Test("short_reset_mid_window", BOTH, model=True),
    Test("short_reset_emergency_hold", BOTH, model=True),
    Test("short_reset_commit_pending", BOTH, model=True),
    Test("short_reset_window_end", BOTH, model=True),
    Test("droop_response", BOTH, model=True),
    Test("emergency_full_ratio", BOTH, model=True),
    Test("emergency_during_ramp", BOTH, model=True),
    Test("ringing_at_floor", BOTH, model=True),
    Test("load_step_droop", BOTH, model=True),
    Test("warn_deglitch", BOTH, model=True),
    Test("recovery_rate", BOTH, model=True),
    Test("edge_spacing", BOTH, model=True),
    Test("throttle_during_ramp", BOTH, model=True),
    Test("emergencies_all_domains", ("large",), model=True),
    Test("sensor_lost_masked", BOTH, model=True),
    Test("emergency_held_without_strobe", BOTH, model=True),
    Test("lowest_margin", BOTH, model=True),
    Test("isolation_record", ("large",), model=True, plusargs=[RECORDING]),
    Test("isolation_busy", ("large",), model=True, plusargs=[REPLAY]),
    Test("isolation_idle", ("large",), model=True, plusargs=[REPLAY]),
    Test("isolation_bit_exact", ("large",), pair=("isolation_busy", "isolation_idle")),
    Test("cap_settle_release", BOTH, model=True, max_cycles=2_500_000),
    Test("pl1_step", BOTH, model=True),
    Test("pl2_step", BOTH, model=True),
    Test("cap_clamp_release", BOTH, model=True),
    Test("cap_off_commit", BOTH, model=True),
    Test("cap_gain_extremes", BOTH, model=True),
    Test("ratio_min_clamp", BOTH, model=True),
    Test("cap_hold_at_top", BOTH, model=True),
    Test("telem_stale_fallback", BOTH, model=True),
    Test("peak_current", BOTH, model=True),
    Test("commit_at_window_end", BOTH, model=True),
    Test("window_change_up", BOTH, model=True),
    Test("window_change_down", BOTH, model=True),
    Test("counter_wrap_pairs", BOTH, model=True),
    Test("window_accuracy", BOTH, model=True),
    Test("random_registers_seed1", BOTH, model=True, bench="random_registers", plusargs=["+SEED=1"]),
    Test("random_registers_seed2", BOTH, model=True, bench="random_registers", plusargs=["+SEED=2"]),
    Test("random_registers_seed3", BOTH, model=True, bench="random_registers", plusargs=["+SEED=3"]),
    Test("random_workloads_seed1", BOTH, model=True, bench="random_workloads", plusargs=["+SEED=1"]),
    Test("random_workloads_seed2", BOTH, model=True, bench="random_workloads", plusargs=["+SEED=2"]),
    Test("random_workloads_seed3", BOTH, model=True, bench="random_workloads", plusargs=["+SEED=3"]),
]

# Runs that read a recording wait for the run that writes it
PRODUCERS = {"isolation_busy": "isolation_record", "isolation_idle": "isolation_record"}


FILE_LIST = "nvr_dpc.f"
PACKAGE = "nvr_dpc_pkg.sv"


def design_folder(design):
    """Folder that holds the design's package, also searched for includes and missing modules."""
    if design is None:
        return ROOT / "rtl"
    return design.resolve() if design.is_dir() else design.resolve().parent


def design_sources(design):
    """The package first, then the DPC's file list, from rtl/ or from a folder or list given instead.

    List entries are relative to the top of the tree that holds the list, as in rtl/nvr_dpc.f. A
    folder without a list gives its DPC files and the synchronizer wrapper, never the regulator's."""
    folder = design_folder(design)
    filelist = design.resolve() if design is not None and not design.is_dir() else folder / FILE_LIST
    if filelist.exists():
        top = filelist.parent.parent
        files = []
        for line in filelist.read_text().split():
            if not line.endswith(".sv"):
                continue
            path = Path(line) if Path(line).is_absolute() else top / line
            if not path.exists():
                path = filelist.parent / Path(line).name
            files.append(path)
    else:
        files = sorted(folder.glob("nvr_dpc_*.sv")) + [folder / "nvr_sync.sv"]
    missing = [str(path) for path in files if not path.exists()]
    if missing:
        raise SystemExit("design files missing: " + ", ".join(missing))
    package = folder / PACKAGE
    return [package] + [path for path in files if path.resolve() != package.resolve()]


def bench_sources():
    tb = DPC / "tb"
    return [tb / "nvr_dpc_tb_pkg.sv"] + sorted(p for p in tb.glob("nvr_dpc_tb_*.sv") if p.name != "nvr_dpc_tb_pkg.sv") + \
        [tb / "nvr_dpc_tb.sv"]


def build(build_dir, name, jobs, cxx_opt, design):
    domains, sensors, events, rails = BUILDS[name]
    obj = build_dir / name
    obj.mkdir(parents=True, exist_ok=True)
    sources = list(dict.fromkeys(design_sources(design)))
    arguments = [
        "--timescale", "1ps/1ps",
        f"-GNUM_DOMAINS={domains}", f"-GSENSORS_PER_DOMAIN={sensors}", f"-GNUM_EVENTS={events}",
        f"-GNUM_RAILS={rails}",
        f"-I{design_folder(design)}", f"-I{DPC / 'tb'}", f"-I{DPC / 'tests'}", "-y", str(design_folder(design)),
    ] + [str(p) for p in sources + bench_sources()]
    return verilate(obj, "nvr_dpc_tb", arguments, jobs, cxx_opt)


def run_one(binary, build_dir, build_name, test):
    start = time.monotonic()
    tag = f"{test.name}.{build_name}"
    out = build_dir / "runs"
    out.mkdir(exist_ok=True)
    trace = out / f"{tag}.trace"
    log = out / f"{tag}.log"
    bench = test.bench or test.name
    extra = [arg.format(runs=out, build=build_name) for arg in test.plusargs]
    command = [
        str(binary), f"+TEST={bench}", f"+TRACE={trace}", f"+PI_GAINS={PI_GAINS}", f"+MAX_CYCLES={test.max_cycles}",
        "+verilator+rand+reset+2", f"+verilator+seed+{test_seed(test)}",
    ] + extra
    with open(log, "w") as handle:
        result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, cwd=out)
    text = log.read_text()
    passed = result.returncode == 0 and f"TEST {bench} PASSED" in text
    notes = [line for line in text.splitlines() if line.startswith(("ERROR", "%Error", "TEST", "domain", "cap", "load"))]
    notes = notes[:16]
    if not passed and f"TEST {bench} " not in text:
        notes.append(f"simulation ended without a result, exit code {result.returncode}")

    # A missing compare script, a crash or a mismatch all fail the test
    if test.model:
        if not COMPARE.exists():
            passed = False
            notes.append(f"model: {COMPARE.relative_to(ROOT)} is missing")
        else:
            compare = subprocess.run([sys.executable, str(COMPARE), str(trace)], capture_output=True, text=True,
                                     cwd=ROOT)
            output = compare.stdout + compare.stderr
            (out / f"{tag}.model.log").write_text(output)
            lines = output.splitlines()
            if compare.returncode != 0:
                passed = False
                notes += ["model: " + line for line in lines[:12]]
            elif lines:
                notes.append("model: " + lines[-1])
    return tag, passed, notes, time.monotonic() - start


def domain0_lines(path):
    """Enable and ratio records of domain 0, with the last cycle of the trace."""
    lines = []
    last = -1
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        if fields[0] == "end":
            last = int(fields[1])
        elif fields[0] in ("enable", "ratio") and fields[2] == "0":
            lines.append((int(fields[1]), line))
    return lines, last


def run_pair(build_dir, build_name, test):
    """Domain 0 must be bit-identical whatever domain 1 does."""
    tag = f"{test.name}.{build_name}"
    traces = [build_dir / "runs" / f"{name}.{build_name}.trace" for name in test.pair]
    if not all(path.exists() for path in traces):
        return tag, False, ["missing trace of " + " or ".join(test.pair)]
    (busy, busy_end), (idle, idle_end) = (domain0_lines(path) for path in traces)
    end = min(busy_end, idle_end)
    busy = [line for cycle, line in busy if cycle <= end]
    idle = [line for cycle, line in idle if cycle <= end]
    if end < 0 or not busy:
        return tag, False, [f"no domain-0 records to compare up to cycle {end}"]
    if busy == idle:
        return tag, True, [f"domain isolation: {len(busy)} domain-0 enable and ratio records bit-identical up to "
                           f"cycle {end}"]
    for index, (first, second) in enumerate(zip(busy, idle)):
        if first != second:
            return tag, False, [f"first difference at record {index}: '{first}' against '{second}'"]
    return tag, False, [f"{len(busy)} against {len(idle)} domain-0 records"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build_dir", type=Path)
    parser.add_argument("--build", choices=sorted(BUILDS), action="append")
    parser.add_argument("filter", nargs="*", help="shell patterns on test names")
    parser.add_argument("-j", "--jobs", type=int, default=min(3, os.cpu_count() or 1))
    parser.add_argument("--list", action="store_true")
    parser.add_argument("--cxx-opt", default="-O1", help="C++ optimization of the testbench build")
    parser.add_argument("--design", type=Path, help="design sources to test in place of rtl/, a folder or a file list")
    args = parser.parse_intermixed_args()

    builds = args.build or list(BUILDS)
    selected = [t for t in TESTS if not args.filter or any(fnmatch.fnmatch(t.name, f) for f in args.filter)]

    # A pair needs both of its runs and a replay its recording
    names = {t.name for t in selected}
    for test in list(selected):
        for part in list(test.pair) + [PRODUCERS[p] for p in test.pair if p in PRODUCERS] + \
                ([PRODUCERS[test.name]] if test.name in PRODUCERS else []):
            if part not in names:
                selected.insert(0, next(t for t in TESTS if t.name == part))
                names.add(part)
    if args.list:
        for test in selected:
            print(test.name, ",".join(test.builds) + (f" known issue: {test.known}" if test.known else ""))
        return 0

    build_dir = args.build_dir.resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    results = []
    needed = [name for name in builds if any(name in t.builds for t in selected)]
    share = max(1, min(args.jobs, memory_jobs()) // max(1, len(needed)))
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(needed))) as builders:
        binaries = dict(zip(needed, builders.map(lambda name: build(build_dir, name, share, args.cxx_opt, args.design),
                                                  needed)))

    # Runs longest first by the times of the last call in this folder, a replay after its recording
    last = read_times(build_dir)
    waiting = []
    for build_name in needed:
        tests = [t for t in selected if build_name in t.builds and not t.pair]
        if binaries[build_name] is None:
            results += [report(t, f"{t.name}.{build_name}", False, ["build failed"]) for t in tests]
            continue
        waiting += [(build_name, t) for t in tests]
    waiting.sort(key=lambda item: -last.get(f"{item[1].name}.{item[0]}", float("inf")))
    done = set()
    times = {}
    running = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as runners:
        while waiting or running:
            for item in list(waiting):
                build_name, test = item
                producer = PRODUCERS.get(test.name)
                if len(running) >= args.jobs:
                    break
                if producer and (producer, build_name) not in done and \
                        any(t.name == producer and b == build_name for b, t in waiting + list(running.values())):
                    continue
                waiting.remove(item)
                running[runners.submit(run_one, binaries[build_name], build_dir, build_name, test)] = item
            finished, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in finished:
                build_name, test = running.pop(future)
                tag, passed, notes, seconds = future.result()
                times[tag] = seconds
                done.add((test.name, build_name))
                results.append(report(test, tag, passed, notes))
    write_times(build_dir, {**last, **times})

    for build_name in needed:
        if binaries[build_name] is None:
            continue
        for test in selected:
            if test.pair and build_name in test.builds:
                tag, passed, notes = run_pair(build_dir, build_name, test)
                results.append(report(test, tag, passed, notes))

    passed = [tag for tag, outcome in results if outcome == "PASS"]
    failed = [tag for tag, outcome in results if outcome == "FAIL"]
    known = [tag for tag, outcome in results if outcome == "KNOWN-FAIL"]
    lifted = [tag for tag, outcome in results if outcome == "LIFT"]
    if known:
        print(f"{len(known)} known failures: " + ", ".join(known))
    if lifted:
        print("known issue may be lifted for " + ", ".join(lifted))
    print(f"{len(passed) + len(lifted)} passed, {len(failed)} failed")
    return 1 if failed or not results else 0


if __name__ == "__main__":
    sys.exit(main())
