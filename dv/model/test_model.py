#!/usr/bin/env python3
"""Self-tests of the reference model."""

import sys

sys.dont_write_bytecode = True

from nvr_model import (CompConfig, CompensatorRail, TraceModel, round20, sat, trim_voltage,
                       ontime_of)

RESULTS = {"passed": 0, "failed": 0}


def expect(condition, message):
    if condition:
        RESULTS["passed"] += 1
    else:
        RESULTS["failed"] += 1
        print(f"FAIL {message}")


def test_arithmetic():
    expect(sat(1 << 40, 32) == (1 << 31) - 1, "sat32 high")
    expect(sat(-(1 << 40), 32) == -(1 << 31), "sat32 low")
    expect(round20(1 << 19) == 1, "round20 half rounds up")
    expect(round20(-(1 << 19)) == 0, "round20 negative half rounds toward plus")
    expect(round20(-(1 << 19) - 1) == -1, "round20 below negative half")
    expect(trim_voltage(1600, 0, 16384) == 1600, "unity trim")
    expect(trim_voltage(1600, 10, 16384 + 8192) == 2385, "trim with offset and gain 1.5")
    expect(trim_voltage(4095, -100, 32767) == 4095, "trim clamps high")
    expect(trim_voltage(5, 100, 16384) == 0, "trim clamps low")
    expect(ontime_of(0x1111, 600) == 639, "on-time of 1/15 at P 600")


def test_first_output():
    # First output after soft start is round20(b0 * (e << 16)) after the clamps
    coefs = [3293554, -3231763, -3293264, 3232053, 2508210, -1935801, 476167]
    cfg = CompConfig(dmin=0, dmax=0x4000, period=600)
    rail = CompensatorRail()
    result = rail.step(10, coefs, cfg)
    raw = (3293554 * (10 << 16) + (1 << 19)) >> 20
    expect(result.output == raw, "first output")
    expect(result.duty == min(raw >> 14, 0x4000), "first duty")

    # Hand-worked second output
    second = rail.step(-3, coefs, cfg)
    partial = 0
    for coef, operand in ((coefs[1], 10 << 16), (coefs[2], 0), (coefs[3], 0), (coefs[5], 0),
                          (coefs[6], 0), (coefs[4], result.history)):
        partial = sat(partial + ((coef * operand + (1 << 19)) >> 20), 32)
    expect(second.partial == partial, "second partial")
    expect(second.output == sat(partial + ((coefs[0] * (-3 << 16) + (1 << 19)) >> 20), 32), "second output")


def test_clamps_and_boost():
    coefs = [1 << 22, 0, 0, 0, 1 << 20, 0, 0]
    cfg = CompConfig(dmin=0x0400, dmax=0x2000, period=600)
    rail = CompensatorRail()
    for _ in range(20):
        result = rail.step(4000, coefs, cfg)
    expect(result.history == 0x2000 << 14, "history held at DMAX")
    expect(result.duty == 0x2000, "duty at DMAX")
    result = rail.step(-4000, coefs, cfg)
    expect(result.history == 0x0400 << 14, "history leaves the clamp at once")

    boost = CompConfig(dmin=0, dmax=0xE000, boost_enable=1, boost_threshold=20, boost_shift=4, period=600)
    rail = CompensatorRail()
    result = rail.step(30, [0] * 7, boost)
    expect(result.boost == 160 and result.duty == 160, "positive boost")
    result = rail.step(-30, [1 << 23] * 1 + [0] * 6, boost)
    expect(result.boost == -160, "negative boost")
    expect(rail.outputs[0] == result.history, "boost stays out of the history")


def synthetic_trace(corrupt=None):
    """A small rail-0 run written the way the top-level testbench logs it."""
    coefs = [3293554, -3231763, -3293264, 3232053, 2508210, -1935801, 476167]
    lines = []
    cycle = 10
    for index, coef in enumerate(coefs):
        lines.append(f"W {cycle} 0x{0x440 + 4 * index:03x} 0x{coef & 0xFFFFFF:x} 15 0")
        cycle += 3
    lines.append(f"W {cycle} 0x400 0x1 15 1")
    cycle += 3
    lines.append(f"W {cycle} 0x13c 0x1 15 0")
    cycle += 3
    lines.append(f"W {cycle} 0x118 0x40000000 15 0")
    cycle += 3
    lines.append(f"W {cycle} 0x10c 0x640 15 0")
    cycle += 3
    lines.append(f"W {cycle} 0x100 0x100 2 0")
    lines.append(f"C {cycle + 1} 0")
    cycle += 3
    lines.append(f"W {cycle} 0x108 0x258 15 0")
    cycle += 3
    lines.append(f"R {cycle} 0x000 0x4e565200 0")
    cycle += 3
    lines.append(f"R {cycle} 0xffc 0x0 1")
    cycle += 3
    lines.append(f"W {cycle} 0x100 0x1 1 0")
    cycle += 1
    lines.append(f"S {cycle} 0 1")
    start = cycle

    rail = CompensatorRail()
    cfg = CompConfig(dmin=0, dmax=0x4000, period=600)
    for number in range(40):
        strobe = start + 20 + 50 * number
        target = 1600
        raw = 1600 + (number * 7) % 11 - 5
        lines.append(f"V {strobe} 0 {raw}")
        lines.append(f"E {strobe + 4} 0 {raw} {target}")
        result = rail.step(target - raw, coefs, cfg)
        duty = result.duty
        if number == corrupt:
            duty ^= 1
        lines.append(f"D {strobe + 19} 0 {duty}")

    # Phase 0 pulses with the width of the latest on-time, then a stage fault
    lines.append(f"P {start + 2} 0 0 1 1")
    for number in range(1, 3):
        rise = start + 600 * number + 300
        duty = [int(line.split()[3]) for line in lines if line.startswith("D ")
                and int(line.split()[1]) < rise - 600][-1]
        width = max((duty * 600 >> 12) >> 4, 16)
        lines.append(f"P {rise - 8} 0 0 0 1")
        lines.append(f"P {rise} 0 1 0 1")
        lines.append(f"P {rise + width} 0 0 0 1")
        lines.append(f"P {rise + width + 8} 0 0 1 1")
    fault = start + 1900
    lines.append(f"G {fault} 0 1")
    lines.append(f"P {fault + 3} 0 0 0 0")
    lines.sort(key=lambda text: int(text.split()[1]))
    return lines


def test_replay():
    model = TraceModel(2, 12)
    check = model.replay(synthetic_trace())
    for message in check.messages:
        print(f"FAIL replay: {message}")
    expect(check.failed == 0 and check.passed > 40, "clean trace passes")

    model = TraceModel(2, 12)
    check = model.replay(synthetic_trace(corrupt=7))
    expect(check.failed >= 1, "one flipped duty bit is found")

    model = TraceModel(2, 12)
    lines = synthetic_trace()
    lines = [line.replace("0x400 0x1 15 1", "0x400 0x1 15 0") for line in lines]
    check = model.replay(lines)
    expect(check.failed >= 1, "an accepted write to the active bank is found")

    model = TraceModel(2, 12)
    lines = [line for line in synthetic_trace() if not line.endswith(" 0 0 0 0")]
    check = model.replay(lines)
    expect(check.failed >= 1, "a phase still driving after a stage fault is found")


def test_hold():
    """Held and replaced samples, with the overrun read-back."""
    coefs = [3293554, -3231763, -3293264, 3232053, 2508210, -1935801, 476167]
    lines = ["W 10 0x100 0x1 1 0", "S 11 0 1"]
    for index, coef in enumerate(coefs):
        lines.append(f"W {2 + index} 0x{0x440 + 4 * index:03x} 0x{coef & 0xFFFFFF:x} 15 0")
    lines += ["W 8 0x10c 0x640 15 0", "W 9 0x13c 0x1 15 0", "W 9 0x100 0x100 2 0", "C 10 0"]
    rail = CompensatorRail()
    cfg = CompConfig()
    kept = [(100, 1590), (103, 1585), (200, 1603), (206, 1597)]
    for cycle, value in [(100, 1590), (103, 1585), (200, 1603), (203, 1591), (206, 1597)]:
        lines.append(f"V {cycle - 4} 0 {value}")
        lines.append(f"E {cycle} 0 {value} 1600")
    for number, (cycle, value) in enumerate(kept):
        duty = rail.step(1600 - value, coefs, cfg).duty
        lines.append(f"D {cycle + 15 + (15 if number % 2 else 0)} 0 {duty}")
    lines.append("R 400 0x15c 0x1 0")
    lines.sort(key=lambda text: int(text.split()[1]))
    check = TraceModel(2, 12).replay(lines)
    for message in check.messages:
        print(f"FAIL hold: {message}")
    expect(check.failed == 0, "held sample keeps its duty, replaced one has none")

    lines = [line.replace("R 400 0x15c 0x1 0", "R 400 0x15c 0x0 0") for line in lines]
    check = TraceModel(2, 12).replay(lines)
    expect(check.failed == 1, "a wrong overrun count is found")


def failures(lines, rails=2, phases=12):
    return TraceModel(rails, phases).replay(lines).failed


def test_registers():
    """Shadow read-back, unaligned addresses, STATUS counts and the share trim."""
    expect(failures(["R 10 0x105 0x0 1"]) == 0, "unaligned read refused")
    expect(failures(["R 10 0x105 0x0 0"]) == 1, "unaligned read accepted is found")
    expect(failures(["W 10 0x10e 0x1 15 0"]) == 1, "unaligned write accepted is found")
    shadow = ["W 10 0x10c 0x640 15 0", "R 13 0x10c 0x640 0"]
    expect(failures(shadow) == 0, "shadow read-back")
    expect(failures([shadow[0], "R 13 0x10c 0x0 0"]) == 1, "active copy read back is found")
    expect(failures(["R 10 0x104 0x0cc00600 0", "R 13 0x204 0x0 0"]) == 0, "counts after reset")
    expect(failures(["R 10 0x104 0x0cc00600 0"], 1, 4) == 2, "small build counts differ")
    expect(failures(["R 10 0x104 0x04400600 0"], 1, 4) == 0, "small build counts")
    expect(failures(["W 10 0x014 0xf 15 0", "R 13 0x104 0x08800600 0", "R 16 0x204 0x04400000 0"]) == 0,
           "counts follow the map")
    expect(failures(["R 10 0x818 0x0 0"]) == 0, "trim zero with sharing off")
    expect(failures(["R 10 0x818 0x5 0"]) == 1, "trim with sharing off is found")
    share = ["W 10 0x138 0x10100000 15 0", "W 13 0x100 0x100 2 0", "C 14 0"]
    expect(failures(share + ["R 20 0x818 0xff0 0"]) == 0, "negative trim inside BOUND")
    expect(failures(share + ["R 20 0x818 0xfe0 0"]) == 1, "trim beyond BOUND is found")


def running_rail(phase_ctrl, count):
    """Rail 0 in run with AUTO add and shed and a given active count."""
    return [f"W 10 0x130 0x{phase_ctrl:x} 15 0", "W 13 0x134 0x006403e8 15 0", "W 16 0x100 0x101 3 0",
            "C 17 0", "S 17 0 1", f"N 17 0 {count}", "S 500 0 2"]


def test_phase_rule():
    currents = [f"I {1200 + 600 * k} 0 -5" for k in range(4)]
    expect(failures(running_rail(0x010401C0, 1) + currents) == 0, "PHASE_MIN 0 acts as 1")
    expect(failures(running_rail(0x010401C0, 2) + currents) >= 1, "missing shed is found")
    shed = running_rail(0x010401C0, 2) + currents[:1] + ["N 1210 0 1"] + currents[1:]
    expect(failures(shed) == 0, "shed at the next boundary")
    manual = running_rail(0x000401C0, 2) + ["W 1000 0x130 0x010401c0 15 0"] + currents
    expect(failures(manual) == 0, "AUTO written but not committed")
    soft = running_rail(0x010401C0, 2)[:-1] + currents
    expect(failures(soft) == 0, "no shed in soft start")


def test_trace_ends():
    lines = ["W 10 0x100 0x101 3 0", "C 11 0", "S 11 0 1", "V 100 0 1600", "E 104 0 1600 0", "D 119 0 0",
             "V 200 0 1600", "E 204 0 1600 0"]
    expect(failures(lines + ["R 230 0x000 0x4e565200 0"]) == 0, "sample in flight at the end")
    expect(failures(lines + ["R 260 0x000 0x4e565200 0"]) == 1, "sample without duty is found")
    expect(failures(lines + ["X 215", "R 300 0x000 0x4e565200 0"]) == 0, "reset drops the sample")


def test_droop_timing():
    lines = ["W 5 0x440 0x100000 15 0", "W 6 0x13c 0x1 15 0", "W 8 0x114 0x8000 15 0",
             "W 11 0x10c 0x640 15 0", "W 16 0x100 0x101 3 0", "C 17 0", "S 17 0 1", "I 100 0 100",
             "V 99 0 1500", "E 103 0 1500 1600", "V 200 0 1500", "E 204 0 1500 1600"]
    expect(failures(lines + ["D 118 0 400", "D 219 0 200"]) == 0, "droop from 4 cycles after the current")
    expect(failures(lines + ["D 118 0 200", "D 219 0 200"]) == 1, "early droop is found")


def main():
    test_arithmetic()
    test_first_output()
    test_clamps_and_boost()
    test_replay()
    test_hold()
    test_registers()
    test_phase_rule()
    test_trace_ends()
    test_droop_timing()
    print(f"{RESULTS['passed']} passed, {RESULTS['failed']} failed")
    return 1 if RESULTS["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
