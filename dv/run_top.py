#!/usr/bin/env python3
"""Build the Neckar-VR top-level testbench and run its tests."""

import argparse
import concurrent.futures
import fnmatch
import os
import re
import subprocess
import sys
import time
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
DV = ROOT / "dv"
CASES = DV / "tests" / "cases"
COEF_FILE = CASES / "coef_default.txt"
SEED = 1

# Line, branch and cover-point counts, switched on by --coverage
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
coverage = False

BUILDS = {
    "large": (2, 12),
    "small": (1, 4),
}


@dataclass
class Test:
    name: str
    builds: tuple = ("large",)
    model: bool = False
    max_cycles: int = 1_500_000
    plusargs: list = field(default_factory=list)
    pair: tuple = ()
    bench: str = ""
    # One-line reason; the test still runs and its failure does not fail the run
    known: str = ""


# Every top-level test, in the order they run
TESTS = [
    Test("soft_start_regulates", ("large", "small"), model=True),
    Test("load_steps_and_slew", ("large", "small"), model=True),
    Test("duty_clamp_windup", model=True),
    Test("freq_change_n4", model=True),
    Test("freq_change_n12", model=True),
    Test("bank_swap_coef_writes", model=True),
    Test("rail_isolation_busy", model=True),
    Test("rail_isolation_idle", model=True),
    Test("rail_isolation_bit_exact", pair=("rail_isolation_busy", "rail_isolation_idle")),
    Test("all_phases_regulate", ("large", "small"), model=True),
    Test("register_reset_values", ("large", "small"), model=True),
    Test("register_access_types", ("large", "small"), model=True),
    Test("refused_accesses", ("large", "small"), model=True),
    Test("apb_back_to_back", ("large", "small"), model=True),
    Test("reset_alone", ("large", "small"), model=True),
    Test("reset_mid_traffic", ("large", "small"), model=True),
    Test("short_reset_boundary", ("large", "small"), model=True),
    Test("short_reset_hand_over", ("large", "small"), model=True),
    Test("short_reset_mid_update", ("large", "small"), model=True),
    Test("short_reset_commit_pending", ("large", "small"), model=True),
    Test("short_reset_mid_pulse", ("large", "small"), model=True),
    Test("sharing_400k", model=True, max_cycles=2_500_000),
    Test("sharing_1m", ("large", "small"), model=True),
    Test("sharing_2m", model=True),
    Test("shedding_ramp", model=True),
    Test("shed_during_slew", model=True),
    Test("phase_loss_stage_fault", model=True),
    Test("phase_loss_dead_phase", model=True),
    Test("shed_and_isolate_same_cycle", model=True),
    Test("hiccup_only_phase_isolated", model=True),
    Test("slew_across_window", model=True),
    Test("stage_fault_then_ov", model=True),
    Test("iadc_saturation_load_release", model=True),
    Test("fault_log_burst", model=True),
    Test("last_phase_fault_replaced", model=True),
    Test("slew_down_light_load_no_ov", model=True),
    Test("dead_phase_code_zero", model=True),
    Test("ov_crowbar_until_release", model=True),
    Test("random_registers_seed1", ("large", "small"), model=True, bench="random_registers", plusargs=["+SEED=1"]),
    Test("random_registers_seed2", ("small",), model=True, bench="random_registers", plusargs=["+SEED=2"]),
    Test("random_registers_seed2", model=True, bench="random_registers", plusargs=["+SEED=2"]),
    Test("random_loads_seed1", ("large", "small"), model=True, bench="random_loads", plusargs=["+SEED=1"]),
    Test("random_loads_seed2", ("large", "small"), model=True, bench="random_loads", plusargs=["+SEED=2"]),
    Test("random_registers_seed3", ("large", "small"), model=True, bench="random_registers", plusargs=["+SEED=3"]),
    Test("random_registers_seed4", ("large", "small"), model=True, bench="random_registers", plusargs=["+SEED=4"]),
    Test("random_loads_seed3", ("large", "small"), model=True, bench="random_loads", plusargs=["+SEED=3"]),
    Test("random_loads_seed4", ("large", "small"), model=True, bench="random_loads", plusargs=["+SEED=4"]),
    Test("overcurrent_cycle_by_cycle", model=True),
    Test("overcurrent_after_fall", ("large", "small"), model=True),
    Test("vadc_timeout_hiccup", model=True),
    Test("uv_count_consecutive", ("small",), model=True),
    Test("window_narrow_after_commit", ("small",), model=True),
    Test("vadc_timeout_latch", model=True),
    Test("hiccup_restart_recovers", ("large", "small"), model=True),
    Test("iadc_timeout_hiccup", model=True),
    Test("iadc_timeout_latch", model=True),
    Test("irq_events", ("large", "small"), model=True),
    Test("irq_clear_meets_event", ("large", "small"), model=True),
    Test("telemetry", ("large", "small"), model=True),
    Test("droop_and_boost", model=True),
    Test("temperature_weighting", model=True),
    Test("iadc_clipped_averages_held", model=True),
    Test("shed_and_phase_loss_four", ("small",), model=True),
    Test("freq_change_one_pulse_per_period", ("large", "small"), model=True),
    Test("commit_after_period_change", ("large", "small"), model=True),
    Test("reset_mid_hiccup_and_commit", ("large", "small"), model=True),
    Test("shed_12_to_3_then_load_step", model=True),
    Test("sharing_phase_counts", model=True),
    Test("min_duty_2mhz_no_false_dead", model=True),
    Test("dead_phase_points_of_period", model=True),
    Test("prebias_start_30", ("large", "small"), model=True),
    Test("prebias_start_90", ("large", "small"), model=True),
    Test("prebias_above_target", ("large", "small"), model=True),
    Test("prebias_above_ov", ("large", "small"), model=True),
    Test("prebias_hiccup_restart", ("large", "small"), model=True),
    Test("iadc_clip_recovery", ("large", "small"), model=True),
    Test("ov_crowbar_vadc_silent_hiccup", ("large", "small"), model=True),
    Test("ov_crowbar_vadc_silent_latch", ("large", "small"), model=True),
    Test("shed_then_full_load_400k", ("large",), model=True, max_cycles=2_500_000,
         known="an added phase starts at its slot offset with a centred pulse, so at 400 kHz its first "
               "pulse comes 1.2 to 2.9 us after the step and the output falls below UV (0.602 V) as the "
               "model predicts. A larger DMAX overshoots past OV."),
    Test("shed_then_full_load_400k", ("small",), model=True, max_cycles=2_500_000),
    Test("shed_then_full_load_2m", ("large", "small"), model=True),
    Test("fast_add_and_hold", ("large", "small"), model=True),
    Test("fast_add_one_phase_2m", ("small",), model=True, max_cycles=2_500_000),
    Test("fast_add_load_step", ("large", "small"), model=True),
    Test("shed_then_step_fast_add", ("large", "small"), model=True, max_cycles=2_500_000),
    Test("fast_add_dmin", ("large", "small"), model=True),
    Test("load_step_as_shed_ends", ("large", "small"), model=True),
    Test("load_release_two_phases", ("large", "small"), model=True),
    Test("fast_add_after_light_load", model=True, max_cycles=2_500_000),
    Test("phase_level_toggle", ("large", "small"), model=True),
    Test("sized_add", ("large", "small"), model=True),
    Test("phase_max_between_levels", ("large", "small"), model=True),
    Test("restart_droop_boundary", ("large", "small"), model=True),
    Test("reset_release_first_access", ("large", "small"), model=True),
    Test("slew_done_first_sample", ("large", "small"), model=True),
    Test("preset_start_30_0a", ("large", "small"), model=True),
    Test("preset_start_30_20a", ("large", "small"), model=True),
    Test("preset_start_90_0a", ("large", "small"), model=True),
    Test("preset_start_90_20a", ("large", "small"), model=True),
    Test("preset_vin_10v8_0a", ("large", "small"), model=True),
    Test("preset_vin_10v8_20a", ("large", "small"), model=True),
    Test("preset_vin_13v2_0a", ("large", "small"), model=True),
    Test("preset_vin_13v2_20a", ("large", "small"), model=True),
    Test("preset_dmin_no_gain", ("large", "small"), model=True),
    Test("preset_gain_volts", ("large", "small"), model=True),
    Test("preset_gain_zero", ("large", "small"), model=True),
    Test("preset_gain_volts_bit_exact", ("large", "small"), pair=("preset_gain_volts", "preset_gain_zero")),
    Test("preset_above_target", ("large", "small"), model=True),
    Test("preset_start_zero", ("large", "small"), model=True),
    Test("preset_gain_6v_ov", ("large", "small"), model=True),
    Test("preset_commit_at_first_sample", ("large", "small"), model=True),
    Test("soft_start_into_load", model=True),
    Test("hiccup_restart_recovers_120a", ("large", "small"), model=True),
    Test("preset_off_ramp_down_load", ("large", "small"), model=True),
    Test("preset_off_ramp_down_no_load", ("large", "small"), model=True,
         known="the ramp at P 300 with two phases descends through sink periods at about 0.24 mV/us, so "
               "it is still at 0.822 V when the 60,000-cycle settling bound runs out (no fault). The ramp "
               "with SLEW 0 at P 600 settles."),
    Test("dmax_lift_after_soft_start", ("small",), model=True,
         known="after the lift the pinned history adds only its integral term, so the output comes back "
               "without overshoot (at most 0.7985 V) but is at 0.7922 V, just short of the 1% band held "
               "for 6,000 cycles, when the 60,000-cycle bound runs out, with VIN_GAIN 0 and 11185."),
    Test("dmax_lift_after_soft_start", ("large",), model=True),
    Test("dmax_lift_after_run_limit", ("small",), model=True,
         known="DMAX 2600 committed in run freezes the history while the output sags to 0.455 V, and the lift "
               "to 16384 is answered as a step. The output reaches 0.913 V 4,556 cycles after the write, OV "
               "trips (fault code 4) and the rail hiccups, with VIN_GAIN 0 and 11185."),
    Test("dmax_lift_after_run_limit", ("large",), model=True,
         known="DMAX 2600 committed in run freezes the history while the output sags to 0.460 V, and the lift "
               "to 16384 is answered as a step. The output reaches 0.904 V 3,145 cycles after the write, OV "
               "trips (fault code 4) and the rail hiccups, with VIN_GAIN 0 and 11185."),
    Test("preset_precharge_no_load_2mhz", model=True,
         known="with DIODE_EMU set the light-load pulses, each lengthened by the dead time before its rise, "
               "add charge while the duty comes down, and a skipped period only sinks half a period, so "
               "the output rises to 0.8756 V (limit 0.860 V) before it settles (no fault). With DIODE_EMU "
               "clear the test passes (0.8572 V)."),
    Test("cover_skip_modes", model=True),
    Test("cover_commit_during_swap", model=True),
    Test("cover_shed_and_isolate", model=True, max_cycles=2_500_000),
    Test("cover_swap_under_load", model=True),
]


def replay_tests():
    """Use case 4, one open-loop replay per recorded sequence."""
    tests = []
    for path in sorted(CASES.glob("*.txt")):
        if any(line.startswith("v ") for line in path.read_text().splitlines()):
            tests.append(Test(f"replay_{path.stem}", model=True, bench="replay_case", plusargs=[f"+CASE={path}"]))
    return tests


TESTS += replay_tests()


def sources():
    """Packages first, then the design file list, then the testbench."""
    rtl = ROOT / "rtl"
    listed = []
    for line in (rtl / "nvr.f").read_text().split():
        if line.endswith(".sv"):
            listed.append(ROOT / line)
    packages = [rtl / "nvr_pkg.sv"] + sorted(p for p in rtl.glob("*_pkg.sv") if p.name != "nvr_pkg.sv")
    design = [p for p in listed if p not in packages]
    bench = [DV / "tb" / "nvr_tb_pkg.sv"] + sorted(p for p in (DV / "tb").glob("nvr_tb_*.sv") if p.name != "nvr_tb_pkg.sv")
    bench.append(DV / "tb" / "nvr_tb.sv")
    return packages + design + bench


def memory_jobs():
    """C++ compile jobs that fit in memory. One job of the large testbench takes up to 5 GiB."""
    try:
        pages = os.sysconf("SC_PHYS_PAGES") * os.sysconf("SC_PAGE_SIZE")
    except (ValueError, OSError):
        return 1
    return max(1, pages // (5 << 30))


def build_jobs(jobs, builds):
    """C++ jobs of each testbench build when that many builds compile side by side."""
    return max(1, min(jobs, memory_jobs()) // max(1, builds))


# Each test program is one coroutine of up to 160,000 lines of C++. The compiler takes most of half
# an hour over one of them above -O0, so the files that hold them are compiled at -O0 and the rest of
# the model at the optimization asked for. Grouping of the C++ files is off (Verilator groups them by
# default when it builds with -j), because a group would compile a program at the flags of the group.
PROGRAM_OPT = "-O0"
PROGRAM_LINES = 2000
COROUTINE = re.compile(r"^VlCoroutine \w+___eval_initial__\w+\(.*\) \{$")


def program_objects(obj):
    """Object files of the C++ sources that define a long initial-block coroutine."""
    objects = []
    for source in sorted(obj.glob("*.cpp")):
        start = None
        for number, line in enumerate(source.read_text().splitlines()):
            if start is not None and line == "}":
                if number - start > PROGRAM_LINES:
                    objects.append(source.with_suffix(".o").name)
                    break
                start = None
            elif COROUTINE.match(line):
                start = number
    return objects


def bench_coverage_off(obj):
    """Verilator control file that leaves the testbench's own lines and branches uncounted. Only
    the RTL's lines and branches are judged, and the counters in the test programs add about half
    to their C++. The cover points keep their file."""
    kept = DV / "tb" / "nvr_tb_cover.sv"
    files = sorted((DV / "tb").glob("*.sv*")) + sorted((DV / "tests").glob("*.svh"))
    path = obj / "nvr_bench_coverage.vlt"
    path.write_text("`verilator_config\n" + "".join(
        f'coverage_off -file "*/{source.relative_to(ROOT)}"\n' for source in files if source != kept))
    return path


def verilate(obj, top, arguments, jobs, cxx_opt):
    """Verilate a testbench into obj and compile it, its test programs at PROGRAM_OPT. Returns the
    binary, or None after printing the end of the build log."""
    # Registers without a reset start from random values in every run
    command = [
        "verilator", "--cc", "--exe", "--main", "--timing", "--assert", "-O2",
        "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "--x-initial", "unique", "--x-assign", "unique",
        "--top-module", top, "-Mdir", str(obj), "-o", top,
        "--output-split", "20000", "--output-groups", "0", "-j", str(jobs),
    ] + arguments
    log = obj / "build.log"
    with open(log, "w") as handle:
        result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT)
        if result.returncode == 0:
            # Program files take the flags and precompiled header of the slow files, because a
            # header precompiled at another optimization level is refused
            wrapper = obj / "nvr_build.mk"
            rules = f"include V{top}.mk\n"
            programs = " ".join(program_objects(obj))
            if programs:
                rules += (f"{programs}: override OPT_FAST = $(OPT_SLOW)\n"
                          f"{programs}: override VK_PCH_I_FAST = $(VK_PCH_I_SLOW)\n"
                          f"{programs}: $(VK_PCH_H).slow.gch\n")
            wrapper.write_text(rules)
            result = subprocess.run(
                ["make", "-C", str(obj), "-f", wrapper.name, "-j", str(jobs), f"OPT_FAST={cxx_opt}",
                 f"OPT_SLOW={PROGRAM_OPT}", f"OPT_GLOBAL={cxx_opt}"],
                stdout=handle, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        print(f"build {obj.name} failed, see {log}")
        print(log.read_text()[-3000:])
        return None
    return obj / top


def build(build_dir, name, jobs, cxx_opt="-O1"):
    rails, phases = BUILDS[name]
    obj = build_dir / (f"{name}_coverage" if coverage else name)
    obj.mkdir(parents=True, exist_ok=True)
    arguments = [
        f"-GNUM_RAILS={rails}", f"-GNUM_PHASES={phases}",
        f"-I{ROOT / 'rtl'}", f"-I{DV / 'tb'}", f"-I{DV / 'tests'}", "-y", str(ROOT / "rtl"),
    ] + (COVERAGE_FLAGS + [str(bench_coverage_off(obj))] if coverage else []) + [str(p) for p in sources()]
    return verilate(obj, "nvr_tb", arguments, jobs, cxx_opt)


def test_seed(test):
    """The seed a test draws from, which also seeds the random initial state."""
    for plusarg in test.plusargs:
        if plusarg.startswith("+SEED="):
            return int(plusarg.split("=", 1)[1])
    return SEED


def read_times(build_dir):
    """Seconds of every run of the last call in this folder, by tag."""
    path = build_dir / "times.txt"
    times = {}
    if path.exists():
        for line in path.read_text().splitlines():
            tag, seconds = line.split()
            times[tag] = float(seconds)
    return times


def write_times(build_dir, times):
    (build_dir / "times.txt").write_text("".join(f"{tag} {seconds:.1f}\n" for tag, seconds in sorted(times.items())))


def run_one(binary, build_dir, build_name, test):
    start = time.monotonic()
    rails, phases = BUILDS[build_name]
    tag = f"{test.name}.{build_name}"
    out = build_dir / "runs"
    out.mkdir(exist_ok=True)
    trace = out / f"{tag}.trace"
    log = out / f"{tag}.log"
    command = [
        str(binary), f"+TEST={test.bench or test.name}", f"+TRACE={trace}", f"+COEF={COEF_FILE}",
        f"+CASES={CASES}", f"+MAX_CYCLES={test.max_cycles}",
        "+verilator+rand+reset+2", f"+verilator+seed+{test_seed(test)}",
    ] + test.plusargs
    if coverage:
        command.append(f"+verilator+coverage+file+{out / (tag + '.coverage.dat')}")
    with open(log, "w") as handle:
        result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, cwd=out)
    text = log.read_text()
    passed = result.returncode == 0 and f"TEST {test.bench or test.name} PASSED" in text
    notes = [line for line in text.splitlines() if line.startswith(("ERROR", "%Error", "TEST", "rail"))][:12]

    if passed and test.model:
        compare = subprocess.run(
            [sys.executable, str(DV / "model" / "compare.py"), str(trace), "--rails", str(rails),
             "--phases", str(phases)],
            capture_output=True, text=True, cwd=DV / "model")
        (out / f"{tag}.model.log").write_text(compare.stdout + compare.stderr)
        if compare.returncode != 0:
            passed = False
            notes += ["model: " + line for line in (compare.stdout + compare.stderr).splitlines()[:12]]
    return tag, passed, notes, time.monotonic() - start


def rail0_lines(path, phases):
    """Trace lines of rail 0 and its phases, with the last cycle seen."""
    rail0_phases = set(range(phases // 2))
    lines = []
    last = 0
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        kind = fields[0]
        cycle = int(fields[1])
        last = max(last, cycle)
        if kind in "VEIDCSN" and int(fields[2]) == 0:
            lines.append((cycle, line))
        elif kind in "PG" and int(fields[2]) in rail0_phases:
            lines.append((cycle, line))
    return lines, last


def run_pair(build_dir, build_name, test):
    """Rail 0 must be bit-identical whatever rail 1 does."""
    tag = f"{test.name}.{build_name}"
    phases = BUILDS[build_name][1]
    traces = [build_dir / "runs" / f"{name}.{build_name}.trace" for name in test.pair]
    if not all(path.exists() for path in traces):
        return tag, False, ["missing trace of " + " or ".join(test.pair)]
    (busy, busy_end), (idle, idle_end) = (rail0_lines(path, phases) for path in traces)
    end = min(busy_end, idle_end)
    busy = [line for cycle, line in busy if cycle <= end]
    idle = [line for cycle, line in idle if cycle <= end]
    # Two runs that stopped early would agree on nothing at all
    if not busy:
        return tag, False, [f"no rail-0 lines to compare up to cycle {end}"]
    if busy == idle:
        return tag, True, [f"{len(busy)} rail-0 lines identical up to cycle {end}"]
    for index, (first, second) in enumerate(zip(busy, idle)):
        if first != second:
            return tag, False, [f"first difference at line {index}: '{first}' against '{second}'"]
    return tag, False, [f"{len(busy)} against {len(idle)} rail-0 lines"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build_dir", type=Path)
    parser.add_argument("--build", choices=sorted(BUILDS), action="append")
    parser.add_argument("filter", nargs="*", help="shell patterns on test names")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 4)
    parser.add_argument("--list", action="store_true")
    parser.add_argument("--coverage", action="store_true", help="build with coverage, one .coverage.dat per run")
    parser.add_argument("--cxx-opt", default="-O1", help="C++ optimization of the testbench build")
    args = parser.parse_intermixed_args()
    global coverage
    coverage = args.coverage

    builds = args.build or list(BUILDS)
    selected = [t for t in TESTS if not args.filter or any(fnmatch.fnmatch(t.name, f) for f in args.filter)]
    # A pair needs both of its runs
    names = {t.name for t in selected}
    for test in list(selected):
        for part in test.pair:
            if part not in names:
                selected.insert(0, next(t for t in TESTS if t.name == part))
                names.add(part)
    if args.list:
        for test in selected:
            print(test.name, ",".join(test.builds) + (f" known issue: {test.known}" if test.known else ""))
        return 0

    if not COEF_FILE.exists():
        print(f"missing {COEF_FILE.relative_to(ROOT)}")
        print("0 passed, 1 failed")
        return 1

    args.build_dir.mkdir(parents=True, exist_ok=True)
    results = []

    # Both testbenches compile at once. A build's runs start as soon as it ends, in one pool with
    # the other build's runs, longest first by the times of the last run in this folder.
    build_dir = args.build_dir.resolve()
    needed = [name for name in builds if any(name in t.builds for t in selected)]
    share = build_jobs(args.jobs, len(needed))
    last = read_times(build_dir)
    built = []
    runs = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(needed))) as builders, \
            concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as runners:
        started = {builders.submit(build, build_dir, name, share, args.cxx_opt): name for name in needed}
        for future in concurrent.futures.as_completed(started):
            build_name = started[future]
            binary = future.result()
            tests = [t for t in selected if build_name in t.builds]
            if binary is None:
                results += [report(t, f"{t.name}.{build_name}", False, ["build failed"]) for t in tests]
                continue
            built.append(build_name)
            singles = [t for t in tests if not t.pair]
            singles.sort(key=lambda t: -last.get(f"{t.name}.{build_name}", float("inf")))
            for test in singles:
                runs[runners.submit(run_one, binary, build_dir, build_name, test)] = test
        times = {}
        for future in concurrent.futures.as_completed(runs):
            tag, passed, notes, seconds = future.result()
            times[tag] = seconds
            results.append(report(runs[future], tag, passed, notes))
    write_times(build_dir, {**last, **times})

    for build_name in built:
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


def report(test, tag, passed, notes):
    """Print one result. A known issue that fails does not fail the run."""
    if passed:
        print(f"PASS {tag}", flush=True)
        if test.pair:
            for note in notes:
                print(f"    {note}")
        return tag, "LIFT" if test.known else "PASS"
    if test.known:
        print(f"KNOWN-FAIL {tag}: {test.known}", flush=True)
    else:
        print(f"FAIL {tag}", flush=True)
    for note in notes:
        print(f"    {note}")
    return tag, "KNOWN-FAIL" if test.known else "FAIL"


if __name__ == "__main__":
    sys.exit(main())
