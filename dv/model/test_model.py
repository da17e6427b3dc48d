#!/usr/bin/env python3
"""Self-tests of the reference model."""

import math
import random
import sys
from fractions import Fraction

sys.dont_write_bytecode = True

from nvr_model import (GAIN_TABLE, CompConfig, CompensatorRail, Sample, TraceModel, every_count, light_load_step,
                       normalize, ontime_of, preset_duty, round20, sat, trim_voltage)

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
    # First output after soft start is round20(b0 * (e' << 8)) after the clamps, e' being e << 8 at N = 12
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


def test_ramp_down_and_boost():
    # A ramp down from a pre-charge with the preset off and b0 of 4.0. Y0 is DMIN << 14 = 16777216,
    # and e = -100 gives u = 16777216 - 4 * (100 << 16) = -9437184, frozen at Y0 with duty DMIN.
    coefs = [1 << 22, 0, 0, 0, 1 << 20, 0, 0]
    cfg = CompConfig(dmin=0x0400, dmax=0x2000, period=600)
    rail = CompensatorRail()
    rail.preset(preset_duty(1700, 0, cfg))
    for _ in range(20):
        result = rail.step(-100, coefs, cfg, soft_start=True)
    expect(result.frozen and result.output == -9437184 and result.duty == 0x0400, "ramp down frozen at DMIN")
    expect(rail.outputs == [16777216] * 3 and rail.errors == [0] * 3, "history kept at DMIN with zero errors")

    # The error turns and the first output above DMIN is 16777216 + 4 * (4 << 16), duty 1088
    result = rail.step(4, coefs, cfg, soft_start=True)
    expect(not result.frozen and result.history == 17825792 and result.duty == 1088, "the answer to e = 4 at once")

    # An excursion that begins in run freezes at p[n] = 17825792
    for _ in range(20):
        result = rail.step(4000, coefs, cfg)
    expect(result.frozen and rail.outputs == [17825792] * 3 and result.duty == 0x2000, "run history frozen")

    boost = CompConfig(dmin=0, dmax=0xE000, boost_enable=1, boost_threshold=20, boost_shift=4, period=600)
    rail = CompensatorRail()
    result = rail.step(30, [0] * 7, boost)
    expect(result.boost == 160 and result.duty == 160, "positive boost")
    result = rail.step(-30, [1 << 23] * 1 + [0] * 6, boost)
    expect(result.boost == -160, "negative boost")
    expect(rail.outputs[0] == result.history, "boost stays out of the history")


COEFS = [3293554, -3231763, -3293264, 3232053, 2508210, -1935801, 476167]
STEP_SMALL = 150


def requests(start, periods, period=600, step=STEP_SMALL, count=4):
    """Voltage requests of rail 0, one cycle after each sample event."""
    return [f"Q {start + n * period + k * step + 1} 0" for n in range(periods) for k in range(count)]


def synthetic_trace(corrupt=None, gain=0, expected_gain=None):
    """A small-build rail-0 run written the way the top-level testbench logs it."""
    lines = []
    cycle = 10
    for index, coef in enumerate(COEFS):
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
    lines.append(f"W {cycle} 0x01c 0x0 15 0")
    cycle += 3
    lines.append(f"W {cycle} 0x144 0x0 15 0")
    cycle += 3
    if gain:
        lines.append(f"W {cycle} 0x16c 0x{gain:x} 15 0")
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
    lines += requests(start, 4)
    lines += [f"P {start} {phase} 0 0 1" for phase in range(4)]

    # Four active phases, so the error is scaled by G(4) = 12288
    rail = CompensatorRail()
    cfg = CompConfig(dmin=0, dmax=0x4000, period=600)
    for number in range(40):
        strobe = start + 20 + 50 * number
        raw = 1600 + (number * 7) % 11 - 5
        target = raw if number == 0 else 1600
        lines.append(f"V {strobe} 0 {raw}")
        lines.append(f"E {strobe + 4} 0 {raw} {target}")
        if number == 0:
            field = gain if expected_gain is None else expected_gain
            rail.preset(preset_duty(raw, field, cfg))
        result = rail.step(target - raw, COEFS, cfg, 4, number == 0)
        duty = result.duty
        if number == corrupt:
            duty ^= 1
        entry = strobe + 4
        lines.append(f"D {entry + (15 if entry % 2 == 0 else 14)} 0 {duty}")
    # With SLEW 0 the target jumps in the cycle after the first hand-over, so run follows a cycle later
    lines.append(f"S {start + 26} 0 2")

    # Phase 0 pulses with the width of the latest on-time, then a stage fault
    for number in range(1, 3):
        rise = start + 600 * number + 300
        duty = [int(line.split()[3]) for line in lines if line.startswith("D ")
                and int(line.split()[1]) < rise - 600][-1]
        width = max((duty * 600 >> 12) >> 4, 16)
        lines.append(f"P {rise} 0 1 0 1")
        lines.append(f"P {rise + width} 0 0 0 1")
        lines.append(f"P {rise + width + 8} 0 0 1 1")
        lines.append(f"P {rise + 600 - 8} 0 0 0 1")
    # No current samples, so every boundary sums zero averages
    lines += [f"I {start + 600 * number + 4} 0 0" for number in range(1, 4)]
    fault = start + 2150
    lines.append(f"G {fault} 0 1")
    lines.append(f"P {fault + 3} 0 0 0 0")
    lines.sort(key=lambda text: int(text.split()[1]))
    return lines


def test_replay():
    check = TraceModel(1, 4).replay(synthetic_trace())
    for message in check.messages:
        print(f"FAIL replay: {message}")
    expect(check.failed == 0 and check.passed > 40, "clean trace passes")

    check = TraceModel(1, 4).replay(synthetic_trace(corrupt=7))
    expect(check.failed >= 1, "one flipped duty bit is found")

    lines = synthetic_trace()
    lines = [line.replace("0x400 0x1 15 1", "0x400 0x1 15 0") for line in lines]
    check = TraceModel(1, 4).replay(lines)
    expect(check.failed >= 1, "an accepted write to the active bank is found")

    lines = [line for line in synthetic_trace() if not line.endswith(" 0 0 0 0")]
    check = TraceModel(1, 4).replay(lines)
    expect(check.failed >= 1, "a phase still driving after a stage fault is found")

    lines = [line for line in synthetic_trace() if line != f"Q {synthetic_start() + 151} 0"]
    check = TraceModel(1, 4).replay(lines)
    expect(check.failed >= 1, "a missing voltage request is found")


def test_preset():
    # Worked example of the specification: 12 V, first sample 1440
    coefs = COEFS
    cfg = CompConfig(dmin=0, dmax=0xE000, period=600)
    d0 = preset_duty(1440, 11185, cfg)
    expect(d0 == 3932, "d0 at 1440 codes and 12 V")
    rail = CompensatorRail()
    rail.preset(d0)
    first = rail.step(0, coefs, cfg)
    expect(first.partial == 64421888 and first.output == 64421888 and first.duty == 3932, "output 0 is Y0")
    expect(rail.outputs == [64421888] * 3 and rail.errors == [0, 0, 0], "history after output 0")

    # Output 1 adds a2 Y0, a3 Y0 and a1 y[0] to the zero error terms
    second = rail.step(-4, coefs, cfg)
    partial = 0
    for coef in (coefs[5], coefs[6], coefs[4]):
        partial = sat(partial + round20(coef * 64421888), 32)
    expect(second.partial == partial, "output 1 partial sum")
    third = rail.step(2, coefs, cfg)
    partial = 0
    for coef, operand in ((coefs[1], -4 << 16), (coefs[5], first.history), (coefs[6], 64421888),
                          (coefs[4], second.history)):
        partial = sat(partial + round20(coef * operand), 32)
    expect(third.partial == partial, "output 2 reads Y0 for y[-1]")

    # Preset off with DMIN 0 is the zero history exactly
    plain = CompensatorRail()
    preset = CompensatorRail()
    preset.preset(preset_duty(1440, 0, cfg))
    same = all(plain.step(e, coefs, cfg) == preset.step(e, coefs, cfg) for e in (12, -7, 30, 0, -250, 5))
    expect(same, "VIN_GAIN 0 and DMIN 0 match the zero history")

    # DMIN 1000 with the preset off holds an integrating set at DMIN with zero error
    floor = CompConfig(dmin=1000, dmax=0xE000, period=600)
    rail = CompensatorRail()
    rail.preset(preset_duty(1440, 0, floor))
    duties = [rail.step(0, coefs, floor).duty for _ in range(200)]
    expect(duties == [1000] * 200, "DMIN 1000 held with zero error")

    # The clamps apply min after max
    expect(preset_duty(4000, 29826, CompConfig(dmin=0, dmax=0x4000)) == 0x4000, "d0 clamped at DMAX")
    expect(preset_duty(4000, 29826, CompConfig(dmin=0x5000, dmax=0x4000)) == 0x4000, "DMIN above DMAX gives DMAX")
    expect(preset_duty(4095, 29826, CompConfig(dmin=0, dmax=0xFFFF)) == 29818, "largest product")

    # Outside 6711 to 29826 the field acts as 0
    wide = CompConfig(dmin=100, dmax=0xFFFF)
    expect([preset_duty(1440, gain, wide) for gain in (12, 6710, 6711, 29826, 29827, 0xFFFF)] ==
           [100, 100, 2359, 10485, 100, 100], "legal range of VIN_GAIN")

    # Trace replay with FEEDFORWARD committed before EN
    check = TraceModel(1, 4).replay(synthetic_trace(gain=11185))
    for message in check.messages:
        print(f"FAIL preset replay: {message}")
    expect(check.failed == 0, "preset trace passes")

    # Every sample carries VIN_GAIN for the rescale, not only the first. No current sample is
    # traced, so V is 0 throughout.
    model = TraceModel(1, 4)
    latched = []
    traced = model.duty

    def record(cycle, index, value):
        sample = model.rails[index].pending[0]
        latched.append((sample.vin_gain, tuple(sample.valley_flags)))
        traced(cycle, index, value)

    model.duty = record
    model.replay(synthetic_trace(gain=11185))
    expect(len(latched) == 40 and set(latched) == {(11185, (0,))}, "every sample latches VIN_GAIN and V")
    check = TraceModel(1, 4).replay(synthetic_trace(gain=11185, expected_gain=0))
    expect(check.failed >= 1, "a soft start without its preset is found")
    check = TraceModel(1, 4).replay(synthetic_trace(gain=0, expected_gain=11185))
    expect(check.failed >= 1, "a preset with VIN_GAIN 0 is found")

    # Low side in a rising soft start: held off with VIN_GAIN 0, synchronous with the preset on
    def soft_start(gain):
        lines = ["W 4 0x01c 0x0 15 0", "W 7 0x144 0x0 15 0", "W 10 0x10c 0x640 15 0", "W 12 0x110 0x100 15 0",
                 "W 13 0x120 0x06400640 15 0", "W 16 0x148 0x1 15 0", f"W 17 0x16c 0x{gain:x} 15 0",
                 "W 19 0x100 0x101 3 0", "C 20 0", "S 20 0 1", "V 100 0 1000", "E 104 0 1000 1000",
                 f"D 119 0 {preset_duty(1000, gain, CompConfig())}", "P 300 0 1 0 1", "P 340 0 0 0 1", "P 348 0 0 1 1",
                 "P 590 0 0 0 1", "I 624 0 0", "I 1224 0 0"]
        lines += requests(20, 3) + [f"P 21 {phase} 0 0 1" for phase in range(4)]
        return failures(sorted(lines, key=lambda text: int(text.split()[1])), 1, 4)

    expect(soft_start(11185) == 0, "low side after the first pulse with the preset on")
    expect(soft_start(0) == 1, "low side in a held-off soft start is found")
    expect(soft_start(12) == 1, "VIN_GAIN 12 keeps the hold-off")


def synthetic_start():
    return int(next(line for line in synthetic_trace() if line.startswith("S ")).split()[1])


def test_hold():
    """Held and replaced samples, with the overrun read-back."""
    lines = ["W 10 0x100 0x1 1 0", "S 11 0 1", "S 102 0 2"]
    for index, coef in enumerate(COEFS):
        lines.append(f"W {2 + index} 0x{0x440 + 4 * index:03x} 0x{coef & 0xFFFFFF:x} 15 0")
    lines += ["W 8 0x10c 0x640 15 0", "W 9 0x13c 0x1 15 0", "W 9 0x100 0x100 2 0", "C 10 0"]
    rail = CompensatorRail()
    cfg = CompConfig()

    # 100 starts in its own slot and keeps the rail busy to 116, 103 waits for 117 and keeps it
    # busy to 132 from another slot, 203 is held for 217 and replaced by 206. A duty is traced 15
    # cycles after a start in an even cycle (rail 0's own) and 14 after one in an odd cycle.
    kept = [(100, 1590), (103, 1585), (200, 1603), (206, 1597)]
    for cycle, value in [(100, 1590), (103, 1585), (200, 1603), (203, 1591), (206, 1597)]:
        lines.append(f"V {cycle - 4} 0 {value}")
        lines.append(f"E {cycle} 0 {value} {1590 if cycle == 100 else 1600}")
    for start, (cycle, value) in zip((100, 117, 200, 217), kept):
        target = 1590 if cycle == 100 else 1600
        duty = rail.step(target - value, COEFS, cfg, soft_start=start < 102).duty
        lines.append(f"D {start + 15 - start % 2} 0 {duty}")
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
    expect(failures(["R 10 0x104 0x0cc00600 0", "R 13 0x204 0x600 0"]) == 0, "counts after reset")
    expect(failures(["R 10 0x104 0x0cc00600 0"], 1, 4) == 2, "small build counts differ")
    expect(failures(["R 10 0x104 0x04400600 0"], 1, 4) == 0, "small build counts")
    expect(failures(["W 10 0x014 0xf 15 0", "R 13 0x104 0x08800600 0", "R 16 0x204 0x04400600 0"]) == 0,
           "counts follow the map")
    expect(failures(["R 10 0x818 0x0 0"]) == 0, "trim zero with sharing off")
    expect(failures(["R 10 0x818 0x5 0"]) == 1, "trim with sharing off is found")
    share = ["W 10 0x138 0x10100000 15 0", "W 13 0x100 0x100 2 0", "C 14 0"]
    expect(failures(share + ["R 20 0x818 0xff0 0"]) == 0, "negative trim inside BOUND")
    expect(failures(share + ["R 20 0x818 0xfe0 0"]) == 1, "trim beyond BOUND is found")


def pulsed_rail(codes, phase_ctrl=0x010404C0, level=0x006403E8, run=True, shed_from=None, extra=(), width=40,
                ripple=0, dead=None, isolated=None, pulses=None):
    """Small-build rail 0 with every phase pulsing once a period at a current code per period.

    ITRIM is left at zero offset and unity gain, so each period average equals its code and the
    rail current of a boundary is the sum over the phases that finished a period before it.
    """
    lines = [f"W 10 0x130 0x{phase_ctrl:x} 15 0", f"W 11 0x134 0x{level:x} 15 0", "W 12 0x01c 0x0 15 0",
             "W 14 0x144 0x0 15 0", "W 16 0x100 0x101 3 0", "C 17 0", "S 17 0 1"] + list(extra)
    start = 17
    lines += requests(start, len(codes))
    lines += [f"P {start} {phase} 0 0 1" for phase in range(4)]
    if run:
        # One sample loads the target, which jumps to VTARGET 0 and ends the soft start. Its duty
        # is held at DMIN, which gives the pulse width of the phases.
        dmin = -(-width * 16 * 4096 // 600)
        lines += [f"W 15 0x118 0x{0xE0000000 | dmin:x} 15 0", "V 50 0 1600", "E 54 0 1600 1600",
                  f"D 69 0 {dmin}", "S 56 0 2"]
    for number, code in enumerate(codes):
        for phase in range(4):
            base = start + number * 600 + phase * STEP_SMALL
            if shed_from is not None and phase == 3 and base >= shed_from:
                if base - 600 < shed_from:
                    lines.append(f"P {base} 3 0 0 0")
                continue
            if pulses is not None and number >= pulses:
                continue
            lines.append(f"P {base + 280} {phase} 1 0 1")
            lines.append(f"P {base + 280 + width} {phase} 0 0 1")
        for cycle in range(start + number * 600 + 5, start + (number + 1) * 600 + 5, 10):
            for phase in range(4):
                since_fall = (cycle - start - phase * STEP_SMALL - 280 - width) % 600
                lifted = ripple if since_fall < 20 and phase != dead else 0
                lines.append(f"A {cycle} {phase} {code + lifted}")
    # Phases 0 and 1 finish a period before each boundary and phases 2 and 3 just after it, and an
    # average of the four codes is code + ripple / 2 (ITRIM gain 1, zero 0)
    def average(number, phase):
        return codes[number] + (ripple + 1) // 2 if phase != dead else codes[number]

    for number in range(len(codes)):
        current = sum(average(number, phase) for phase in (0, 1) if phase != isolated)
        if number:
            current += sum(average(number - 1, phase) for phase in (2, 3)
                           if shed_from is None or phase != 3 or start + number * 600 + 450 < shed_from)
        lines.append(f"I {start + (number + 1) * 600 + 4} 0 {current}")
    lines.sort(key=lambda text: int(text.split()[1]))
    return lines


def test_phase_rule():
    # DEBOUNCE 4 boundaries below (N - 1) * SHED_LEVEL, judged on the model's own rail current
    low = [5] * 8
    expect(failures(pulsed_rail(low, shed_from=2900), 1, 4) == 0, "shed after the debounce, phase 3 goes off")
    expect(failures(pulsed_rail(low), 1, 4) >= 1, "missing shed is found")
    expect(failures(pulsed_rail(low, shed_from=1300), 1, 4) >= 1, "early shed is found")
    manual = pulsed_rail(low, phase_ctrl=0x000404C0, extra=["W 1000 0x130 0x010404c0 15 0"])
    expect(failures(manual, 1, 4) == 0, "AUTO written but not committed")
    expect(failures(pulsed_rail(low, run=False), 1, 4) == 0, "no shed in soft start")
    high = [120] * 8
    expect(failures(pulsed_rail(high), 1, 4) == 0, "no shed above the shed level")
    telemetry = pulsed_rail([25] * 4) + ["R 2000 0x154 0x000000ec 0"]
    expect(failures(sorted(telemetry, key=lambda text: int(text.split()[1])), 1, 4) == 0,
           "rail current in TELEM_I from the samples")
    telemetry[-1] = "R 2000 0x154 0x000000f0 0"
    expect(failures(sorted(telemetry, key=lambda text: int(text.split()[1])), 1, 4) >= 1, "wrong TELEM_I is found")
    current = pulsed_rail([25] * 3) + ["R 1500 0x810 0x19 0"]
    expect(failures(sorted(current, key=lambda text: int(text.split()[1])), 1, 4) == 0, "phase CURRENT")


def test_dead_phase():
    # Phase 1 shows no ripple. Its first peak is strobed at 492 (fall at 487), so its PWM must be
    # off from 495 and its enable low from 496, with a dead-phase record. The PWM is already off.
    extra = ["W 13 0x020 0x00010005 15 0"]
    lines = pulsed_rail([40] * 3, ripple=10, dead=1, extra=extra, isolated=1)
    lines = [line for line in lines if not (line.startswith("P ") and line.split()[2] == "1"
                                            and int(line.split()[1]) > 490)]
    good = sorted(lines + ["P 496 1 0 0 0", "R 600 0x024 0x82010000 0"], key=lambda text: int(text.split()[1]))
    expect(failures(good, 1, 4) == 0, "dead phase isolated, enable low 4 cycles after its peak")
    late = sorted(lines + ["P 497 1 0 0 0"], key=lambda text: int(text.split()[1]))
    expect(failures(late, 1, 4) >= 1, "a late isolation is found")
    healthy = pulsed_rail([40] * 3, ripple=10, extra=extra)
    expect(failures(healthy, 1, 4) == 0, "phases with ripple stay on")


def test_skipped_periods():
    # Every phase pulses in periods 0 to 4 and skips periods 5 to 9. Phase k's period m ends at
    # 617 + 600 m + 150 k, and a skipped one takes the last sample before that, the code of period m
    # for phase 0 and of period m + 1 for the others. From the boundary at 617 + 600 n with n >= 6
    # on, each phase's latest average is that of its period n - 1.
    codes = [100] * 6 + [110, 120, 130, 140]
    lines = [line for line in pulsed_rail(codes, pulses=5) if not line.startswith("I ")]
    currents = [200] + [400] * 5 + [codes[n - 1] + 3 * codes[n] for n in (6, 7, 8)]

    def replay(values):
        traced = [f"I {617 + n * 600 + 4} 0 {value}" for n, value in enumerate(values)]
        return failures(sorted(lines + traced, key=lambda text: int(text.split()[1])), 1, 4)

    expect(replay(currents) == 0, "rail current from skipped periods")
    expect(replay(currents[:7] + [currents[7] + 1] + currents[8:]) == 1,
           "a rail current one off after skipped periods is found")



def test_skips_after_shed():
    # PHASE_MIN 3, so phase 3 alone is shed (its enable falls at 3467) and every phase skips from
    # period 6 on. Phase 0 keeps slot 0 and offset 0 through the shed, so its skipped period m
    # still ends at 617 + 600 m with the code of that period, here 20, 30, 40 and 50. Phases 1
    # and 2 read 5 throughout. From n = 7 on the boundary at 617 + 600 n sees phase 0's period
    # n - 1, so the rail current is that code plus 10.
    codes = [5] * 10
    phase_zero = {6: 20, 7: 30, 8: 40, 9: 50}
    lines = []
    for line in pulsed_rail(codes, phase_ctrl=0x010404C3, shed_from=2900, pulses=6):
        fields = line.split()
        if fields[0] == "I":
            continue
        if fields[0] == "A" and fields[2] == "0" and (int(fields[1]) - 22) // 600 in phase_zero:
            line = f"A {fields[1]} 0 {phase_zero[(int(fields[1]) - 22) // 600]}"
        lines.append(line)
    currents = [10, 20, 20, 20, 20, 15, 15] + [phase_zero[n - 1] + 10 for n in (7, 8, 9)]

    def replay(values):
        traced = [f"I {617 + n * 600 + 4} 0 {value}" for n, value in enumerate(values)]
        return failures(sorted(lines + traced, key=lambda text: int(text.split()[1])), 1, 4)

    expect(replay(currents) == 0, "rail current of the lowest phase skipping after a shed")
    expect(replay(currents[:8] + [currents[8] + 1] + currents[9:]) == 1,
           "a rail current one off after a shed and skipped periods is found")

def test_light_load_count():
    # The worked example of the interface specification (Pulse placement) at MIN_ON 16 and w = 10.
    # Phase 0 starts at a = 0 and phase 1 at a = 8.
    examples = {0: [(False, 10), (True, 4), (False, 14), (True, 8), (True, 2), (False, 12), (True, 6), (True, 0)],
                8: [(True, 2), (False, 12), (True, 6), (True, 0), (False, 10), (True, 4), (False, 14), (True, 8)]}
    for start, expected in examples.items():
        counts = {(0, start)}
        pattern = []
        for _ in range(8):
            pulsed = bool(light_load_step(counts, [160], 4, 16, True)[0])
            counts, judged = light_load_step(counts, [160], 4, 16, pulsed)
            pattern.append((pulsed, next(iter(counts))[1]))
        expect(judged and pattern == expected, f"light-load example from a = {start}, {pattern}")
    expect(light_load_step({(0, 4)}, [160], 4, 16, True)[0] == set(), "a pulse the count does not reach is found")

    # Dither: 9 + 8/16 counts is 10 wide in the periods with bitrev4(k) < 8, which are the even k
    expect(light_load_step({(2, 6)}, [152], 4, 16)[0] == {(3, 0)}, "dithered width 10 at k = 2 reaches MIN_ON")
    expect(light_load_step({(1, 6)}, [152], 4, 16)[0] == {(2, 15)}, "width 9 at k = 1 does not")

    # Outside the band the count holds, and below SKIP or at MIN_ON nothing is judged
    expect(light_load_step({(5, 7)}, [48, 256], 4, 16, True) == ({(6, 7)}, False), "widths 3 and 16 not judged")

    # A commit that lowered MIN_ON below a count reached holds the count at MIN_ON - 1
    expect(light_load_step({(0, 14)}, [128], 4, 10)[0] == {(1, 9)}, "count held at MIN_ON - 1")
    expect(every_count(16) == {(k, a) for k in range(16) for a in range(16)}, "every pair of an unknown phase")


# Light-load pulses and skips of phases 0 to 3 at w = 10 and MIN_ON = 16, worked by hand from the
# Pulse placement rule. The count of phase p starts at (bitrev4(p) * 16) >> 4 = bitrev4(p), which
# is 0, 8, 4 and 12. A period pulses when a + 10 reaches 16 and leaves a + 10 - 16, and otherwise
# skips and leaves a + 10. Five pulses of 16 carry the 80 counts of eight periods, so every
# phase is back at its start value after eight periods and its pattern repeats. Each row gives
# a + 10 with the decision, then the counts left.
#   phase 0, a = 0:  10 S, 20 P, 14 S, 24 P, 18 P, 12 S, 22 P, 16 P, counts 10 4 14 8 2 12 6 0
#   phase 1, a = 8:  18 P, 12 S, 22 P, 16 P, 10 S, 20 P, 14 S, 24 P, counts 2 12 6 0 10 4 14 8
#   phase 2, a = 4:  14 S, 24 P, 18 P, 12 S, 22 P, 16 P, 10 S, 20 P, counts 14 8 2 12 6 0 10 4
#   phase 3, a = 12: 22 P, 16 P, 10 S, 20 P, 14 S, 24 P, 18 P, 12 S, counts 6 0 10 4 14 8 2 12
LIGHT_PATTERNS = ("SPSPPSPP", "PSPPSPSP", "SPPSPPSP", "PPSPSPPS")


def light_rail(schedules, patterns=None, isolate=None, periods=10, dmin=1093):
    """Small-build rail 0 in run at a light-load duty (DMIN 1093 gives t = 160, w = 10 and no
    dither), with every phase's periods given as (start, length) and a pulse of MIN_ON = 16 in
    each period marked P in its repeating pattern of pulses and skips. Every phase strobes a
    current code in each cycle 2 modulo 10, and a code changes every 10 cycles, so a misplaced
    period end reads another code. Returns the trace without rail currents, and the rail current
    of each boundary by the Captures rule."""
    patterns = patterns or LIGHT_PATTERNS
    start = 17
    lines = ["W 10 0x130 0x000404c0 15 0", "W 12 0x01c 0x0 15 0", "W 14 0x144 0x0 15 0",
             f"W 15 0x118 0x{0xE0000000 | dmin:x} 15 0", "W 16 0x100 0x101 3 0", "C 17 0", "S 17 0 1",
             "V 50 0 1600", "E 54 0 1600 1600", f"D 69 0 {dmin}", "S 56 0 2"]
    lines += requests(start, periods)
    lines += [f"P {start + 2} {phase} 0 0 1" for phase in range(4)]
    end = start + periods * 600

    def code(phase, strobe):
        return 50 + 7 * phase + (strobe // 10) % 11

    written = {phase: [] for phase in range(4)}
    for phase, schedule in enumerate(schedules):
        last = isolate[1] if isolate and isolate[0] == phase else end
        strobes = [cycle for cycle in range(22, last, 10)]
        lines += [f"A {cycle} {phase} {code(phase, cycle)}" for cycle in strobes]
        pattern = patterns[phase]
        for number, (first, length) in enumerate(schedule):
            if first + length > last:
                break
            if pattern[number % len(pattern)] == "P":
                rise = first + (length >> 1) - 8
                lines += [f"P {rise} {phase} 1 0 1", f"P {rise + 16} {phase} 0 0 1"]
                valley = max(s for s in strobes if s < rise)
                peak = min(s for s in strobes if s > rise + 16)
                written[phase].append((peak, (code(phase, valley) + code(phase, peak) + 1) >> 1))
            else:
                latest = max(s for s in strobes if s <= first + length)
                written[phase].append((first + length, code(phase, latest)))
    if isolate:
        phase, cycle = isolate
        lines += [f"G {cycle} {phase} 1", f"P {cycle + 3} {phase} 0 0 0"]

    # The rail current of each boundary sums the latest average of every phase not isolated by then
    currents = []
    for number in range(1, periods):
        boundary = start + number * 600
        total = 0
        for phase in range(4):
            if isolate and isolate[0] == phase and isolate[1] < boundary:
                continue
            done = [value for cycle, value in written[phase] if cycle < boundary]
            total += done[-1] if done else 0
        currents.append((boundary, total))
    lines.sort(key=lambda text: int(text.split()[1]))
    return lines, currents


def replay_currents(lines, currents, change=None):
    traced = [f"I {boundary + 4} 0 {value + (1 if boundary == change else 0)}" for boundary, value in currents]
    check = TraceModel(1, 4).replay(sorted(lines + traced, key=lambda text: int(text.split()[1])))
    return check


def test_light_load_periods():
    # The enables rise in cycle 19, so every phase runs from 18. Phase 0 (offset 0) starts its
    # first period at the boundary of 617 and phases 1 to 3 at their offsets 167, 317 and 467.
    schedules = [[(first + 600 * n, 600) for n in range(10)] for first in (617, 167, 317, 467)]
    lines, currents = light_rail(schedules)
    check = replay_currents(lines, currents)
    for message in check.messages:
        print(f"FAIL light load: {message}")
    expect(check.failed == 0, "rail currents of light-load periods placed from the first period")
    expect(replay_currents(lines, currents, 1817).failed == 1, "a rail current one off at light load is found")

    # Phase 1's pulse of its third period moved into its second, where a count of 2 plus 10 stays
    # below MIN_ON
    moved = [line.replace("P 1659 1 1 0 1", "P 1059 1 1 0 1").replace("P 1675 1 0 0 1", "P 1075 1 0 0 1")
             for line in lines]
    check = replay_currents(sorted(moved, key=lambda text: int(text.split()[1])), currents)
    expect(any("P @767 phase 1: a pulse" in message for message in check.messages),
           f"a light-load pulse in the wrong period is found, {check.messages[:2]}")

    # Every phase counted from 0 instead of its own start value. Phase 1 then skips its first
    # period, where a count of 8 plus 10 must pulse.
    lines, currents = light_rail(schedules, patterns=[LIGHT_PATTERNS[0]] * 4)
    check = replay_currents(lines, currents)
    expect(any("P @167 phase 1: no pulse" in message for message in check.messages),
           f"phases counted from 0 at light load are found, {check.messages[:2]}")

    # Phase 3 is isolated at 2423, N falls to 3 and the offsets move from 150 to 200 counts.
    # Phase 1 (150 to 200) runs one period of 650 counts and phase 2 (300 to 400) one of 700.
    schedules[1] = [(167 + 600 * n, 600) for n in range(4)] + [(2567, 650)] + \
        [(3217 + 600 * n, 600) for n in range(5)]
    schedules[2] = [(317 + 600 * n, 600) for n in range(4)] + [(2717, 700)] + \
        [(3417 + 600 * n, 600) for n in range(4)]
    lines, currents = light_rail(schedules, isolate=(3, 2423))
    check = replay_currents(lines, currents)
    for message in check.messages:
        print(f"FAIL light load after an isolation: {message}")
    expect(check.failed == 0, "rail currents of periods placed through a re-interleave")
    expect(replay_currents(lines, currents, 3617).failed == 1,
           "a rail current one off after a re-interleave is found")


def captured_rail(periods, zeros, width=40):
    """Small-build rail 0 in run whose phases have the given captures per period: a (valley,
    peak) pair, or a single code for a skipped period whose latest sample it is. Returns the
    trace and, per boundary, the rail current and V expected from the Captures rule."""
    start = 17
    dmin = -(-width * 16 * 4096 // 600)
    lines = ["W 10 0x130 0x000404c0 15 0", "W 12 0x01c 0x0 15 0", "W 14 0x144 0x0 15 0",
             f"W 15 0x118 0x{0xE0000000 | dmin:x} 15 0", "W 16 0x100 0x101 3 0", "C 17 0", "S 17 0 1",
             "V 50 0 1600", "E 54 0 1600 1600", f"D 69 0 {dmin}", "S 56 0 2"]
    lines += [f"W {2 + phase} 0x{0x800 + 0x20 * phase:x} 0x{0x10000000 | zero:x} 15 0"
              for phase, zero in enumerate(zeros)]
    lines += requests(start, len(periods))
    lines += [f"P {start} {phase} 0 0 1" for phase in range(4)]

    # Each period's average and flag, from the cycle it is written
    written = {phase: [] for phase in range(4)}
    for number, captures in enumerate(periods):
        for phase, capture in enumerate(captures):
            base = start + number * 600 + phase * STEP_SMALL
            zero = zeros[phase]
            if isinstance(capture, int):
                lines.append(f"A {base + 300} {phase} {capture}")
                valley = peak = capture
                done = base + 600
            else:
                valley, peak = capture
                rise = base + 280
                lines += [f"A {rise - 5} {phase} {valley}", f"P {rise} {phase} 1 0 1",
                          f"P {rise + width} {phase} 0 0 1", f"A {rise + width + 5} {phase} {peak}"]
                done = rise + width + 5
            clipped = {valley, peak} & {0, 1023}
            average = None if clipped else (valley + peak - 2 * zero + 1) >> 1
            flag = None if clipped else int(not isinstance(capture, int) and 4 * (valley - zero) > peak - valley)
            written[phase].append((done, average, flag))

    # The latest average and flag of every phase at each boundary, a clipped period keeping both
    expected = []
    for number in range(len(periods)):
        boundary = start + (number + 1) * 600
        current = 0
        flags = []
        for phase in range(4):
            average = flag = 0
            for done, value, bit in written[phase]:
                if done < boundary and value is not None:
                    average, flag = value, bit
            current += average
            flags.append(flag)
        lines.append(f"I {boundary + 4} 0 {current}")
        expected.append((boundary, current, int(all(flags))))
    lines.sort(key=lambda text: int(text.split()[1]))
    return lines, expected


def test_valley_flags():
    # Phase 1 has a ZERO of 60, so its flag needs 4 * (valley - 60) > peak - valley. Per period:
    # 1 a low valley on phase 0, 2 phase 0 just above and phase 1 at equality, 3 clips high on
    # phase 2 and low on phase 3, 4 a low valley on phase 2, 5 a clip that keeps phase 2 cleared,
    # 6 to 8 skipped periods and 9 and 10 pulses again. Boundary m sees period m of phases 0 and
    # 1 and period m - 1 of phases 2 and 3, and period m - 1 of a phase that skipped period m.
    # V is 0 at the first boundary, because phases 2 and 3 have no average yet, set at boundaries
    # 3 and 4 (the clips keep the flags of period 2), and set again only at boundary 10.
    good = (100, 110)
    periods = [(good, good, good, good),
               ((10, 60), good, good, good),
               ((13, 60), (100, 260), good, good),
               (good, (101, 260), (1023, 1023), (0, 50)),
               (good, good, (5, 40), good),
               (good, good, (0, 30), good),
               (100, 100, 100, 100),
               (100, 100, 100, 100),
               (100, 100, 100, 100),
               (good, good, good, good),
               (good, good, good, good)]
    lines, expected = captured_rail(periods, (0, 60, 0, 0))
    model = TraceModel(1, 4)
    check = model.replay(lines)
    for message in check.messages:
        print(f"FAIL valley flags: {message}")
    flags = [(boundary, value) for boundary, _, value in expected]
    logged = [(boundary, low) for boundary, low, high in model.rails[0].valley_log if low == high]
    expect(check.failed == 0 and check.passed > 20, "rail currents of flagged periods")
    expect([value for _, value in flags] == [0, 0, 0, 1, 1, 0, 0, 0, 0, 0, 1],
           f"hand-worked V per boundary, {flags}")
    expect(logged == flags, f"model V per boundary {model.rails[0].valley_log}")

    # The rail current of boundary 3 arrives at 2421, so a sample handed over at 2424 still takes
    # the V of boundary 2 and one handed over at 2425 that of boundary 3. Only V is looked at.
    model = TraceModel(1, 4)
    latched = []
    traced = model.duty

    def record(cycle, index, value):
        latched.append(model.rails[index].pending[0].valley_flags)
        traced(cycle, index, value)

    model.duty = record
    extra = ["V 2420 0 1600", "E 2424 0 1600 1600", "D 2439 0 0", "V 2421 0 1600", "E 2425 0 1600 1600",
             "D 2455 0 0"]
    model.replay(sorted(lines + extra, key=lambda text: int(text.split()[1])))
    expect(latched[1:] == [[0], [1]], f"a sample takes the V of the droop it uses, {latched}")

    # V from the flag ranges of the contributing phases and of those the model is unsure of
    expect(TraceModel.rail_valley([(1, 1), (1, 1)], []) == (1, 1), "every contributing flag set gives 1")
    expect(TraceModel.rail_valley([(1, 1), (0, 0)], []) == (0, 0), "one cleared flag gives 0")
    expect(TraceModel.rail_valley([], []) == (0, 0), "no contributing phase gives 0")
    expect(TraceModel.rail_valley([(1, 1)], [(0, 0)]) == (0, 1), "a phase that may contribute with a cleared flag")
    expect(TraceModel.rail_valley([], [(1, 1)]) == (0, 1), "a lone phase that may contribute")
    expect(TraceModel.rail_valley([(0, 1), (1, 1)], []) == (0, 1), "a flag known only as 0 or 1")


def test_trace_ends():
    lines = ["W 10 0x100 0x101 3 0", "C 11 0", "S 11 0 1", "V 100 0 1600", "E 104 0 1600 1600", "D 119 0 0",
             "S 106 0 2",
             "V 200 0 1600", "E 204 0 1600 0"]
    expect(failures(lines + ["R 230 0x000 0x4e565200 0"]) == 0, "sample in flight at the end")
    expect(failures(lines + ["R 260 0x000 0x4e565200 0"]) == 1, "sample without duty is found")
    expect(failures(lines + ["X 215", "R 300 0x000 0x4e565200 0"]) == 0, "reset drops the sample")


def test_droop_timing():
    # b0 of 1.0 with N = 4 gives a duty of 12 e. The first boundary at 617 sums phases 0 and 1
    # (25 each), because the peak of phase 2 is strobed at 615 and its average is not written
    # yet, so R_LL 0.5 gives D = 25 from hand-overs 8 cycles after the boundary.
    extra = ["W 5 0x440 0x100000 15 0", "W 6 0x13c 0x1 15 0", "W 8 0x114 0x8000 15 0", "W 9 0x10c 0x640 15 0",
             "V 50 0 1500", "E 54 0 1500 1500", "D 69 0 0", "S 56 0 2"]
    lines = pulsed_rail([25] * 2, run=False, extra=extra, width=16)
    samples = ["V 620 0 1500", "E 624 0 1500 1600", "V 621 0 1500", "E 625 0 1500 1600"]
    good = lines + samples + ["D 639 0 1200", "D 655 0 900"]
    expect(failures(sorted(good, key=lambda text: int(text.split()[1])), 1, 4) == 0,
           "droop from 4 cycles after the rail current")
    early = lines + samples + ["D 639 0 900", "D 655 0 900"]
    expect(failures(sorted(early, key=lambda text: int(text.split()[1])), 1, 4) == 1, "early droop is found")


def test_sequencing():
    """Rail states and commits come from the model, and the S and C lines are only compared."""
    start = ["W 7 0x144 0x0 15 0", "W 10 0x10c 0x640 15 0", "W 13 0x120 0x06400640 15 0", "W 16 0x148 0x1 15 0",
             "W 19 0x100 0x101 3 0", "C 20 0", "S 20 0 1"] + requests(20, 3)

    def count(lines):
        return failures(sorted(lines, key=lambda text: int(text.split()[1])), 1, 4)

    # The first sample loads T and SLEW 0 jumps to 1600, so run follows at h + 2
    run = ["V 100 0 1590", "E 104 0 1590 1590", "D 119 0 0", "S 106 0 2", "I 624 0 0", "I 1224 0 0"]
    expect(count(start + run) == 0, "soft start ends in the cycle after T reaches the target")
    expect(count(start + run[:3] + ["S 107 0 2"] + run[4:]) == 1, "a late run line is found")
    expect(count(start + run[:3] + run[4:]) == 1, "a missing run line is found")

    # An OV sample handed over at 204 gives FAULT and the crowbar from 205 or 206. The release
    # sample at 354 ends the crowbar, and the hiccup of 1024 cycles restarts the rail at 1379 or 1380.
    ov = ["V 200 0 1700", "E 204 0 1700 1600", "S 205 0 3", "R 300 0x104 0x04400013 0", "V 350 0 1590",
          "E 354 0 1590 0", "R 400 0x104 0x04400023 0", "S 1379 0 1"]
    expect(count(start + run + ov) == 0, "OV, crowbar, release and hiccup restart")
    expect(count(start + run + ov[:2] + ["S 207 0 3"] + ov[3:]) == 1, "a late fault line is found")
    expect(count(start + run + ov[:-1]) == 1, "a missing hiccup restart is found")
    expect(count(start + run + ov + ["D 219 0 0"]) == 1, "a duty of the abandoned OV sample is found")
    expect(count(start + run + ov + ["R 500 0x160 0x4 0", "R 1500 0x160 0x104 0"]) == 0,
           "FAULT_STATUS shows OV and one restart")
    expect(count(start + run + ov + ["R 500 0x160 0x5 0"]) == 1, "a wrong fault code is found")
    held = [line.replace("0x04400023", "0x04400013") for line in ov]
    expect(count(start + run + held) == 1, "a crowbar reported after its release is found")

    # A commit of a running rail moves at the boundary at 620 and is seen from 621. A shadow write
    # whose first access cycle is the boundary is still refused.
    commit = ["W 300 0x10c 0x600 15 0", "W 303 0x100 0x101 2 0", "R 306 0x100 0x101 0", "W 621 0x10c 0x5f0 15 1",
              "C 621 0", "R 700 0x100 0x1 0"]
    expect(count(start + run + commit) == 0, "commit at the boundary")
    moved = [line.replace("C 621 0", "C 622 0") for line in commit]
    expect(count(start + run + moved) == 1, "a commit line a cycle late is found")

    # The request at 321 gets no answer within VADC_TIMEOUT 16, so the timeout is raised at 338
    timeout = ["W 7 0x144 0x10 15 0", "W 10 0x10c 0x640 15 0", "W 19 0x100 0x101 3 0", "C 20 0", "S 20 0 1",
               "V 30 0 1600", "E 34 0 1600 1600", "D 49 0 0", "S 36 0 2", "V 180 0 1600", "E 184 0 1600 1600",
               "D 199 0 0"] + requests(20, 1)
    expect(count(timeout + ["S 340 0 3", "R 400 0x024 0x86000000 0"]) == 0, "voltage ADC timeout and its record")
    expect(count(timeout + ["S 330 0 3"]) == 1, "an early timeout fault is found")
    expect(count(timeout + ["V 330 0 1600", "E 334 0 1600 1600", "D 349 0 0"]) == 0, "a late answer in time")

    # Clearing EN turns the rail off in the cycle after the write
    off = ["W 500 0x100 0x0 1 0", "S 501 0 0", "R 700 0x104 0x04400000 0"]
    expect(count(start + run[:4] + off) == 0, "off in the cycle after the write")
    expect(count(start + run[:4] + off[:1]) == 1, "a missing off line is found")


def test_filter_states():
    # b0 of 1.0 and a1 of 1.0 make an integrator. The first sample fits a droop of 20 (y = 80 << 16)
    # and of 30 (y = 70 << 16), and the boost holds both duties at DMAX. The second sample has
    # e = 0 and no boost, so its duty of 280 fits only the second droop.
    def replay(second_duty):
        model = TraceModel(1, 4)
        rail = model.rails[0]
        rail.coef[0] = [1 << 20, 0, 0, 0, 1 << 20, 0, 0]
        boosted = CompConfig(dmin=0, dmax=0x4000, boost_enable=1, boost_threshold=0, boost_shift=8, period=600)
        plain = CompConfig(dmin=0, dmax=0x4000, period=600)
        rail.pending.append(Sample(100, 104, 104, 1000, 1100, [20, 30], [12], [0], boosted, 119))
        rail.pending.append(Sample(200, 204, 204, 1000, 1000, [0], [12], [0], plain, 219))
        model.duty(119, 0, 0x4000)
        model.duty(219, 0, second_duty)
        return model.check

    check = replay(280)
    expect(check.failed == 0 and check.passed == 6, "a later duty picks the second of two fitting states")
    expect(replay(320).failed == 0, "or the first")
    expect(replay(300).failed == 1, "a duty that fits neither is found")


# The rule written out from its text, with exact fractions for every rounding

def spec_round(value):
    """Nearest integer, halves up."""
    return math.floor(Fraction(value) + Fraction(1, 2))


def spec_gain(count):
    return spec_round(Fraction(4096 * 12, max(count, 1)))


def spec_ratio(before, count):
    return spec_round(Fraction(4096 * max(before, 1), max(count, 1)))


def spec_scale(value, factor, bits=24):
    return sat(spec_round(Fraction(value * factor, 4096)), bits)


def spec_normalize(error, count):
    """e' in units of 1/256 code, e * G(N) / 4096 rounded to 8 fraction bits."""
    return sat(spec_round(Fraction(error * spec_gain(count) * 256, 4096)), 24)


def spec_level(setpoint, vin_gain, average):
    if 6711 <= vin_gain <= 29826:
        return math.floor(Fraction(max(setpoint, 0) * vin_gain, 4096)) * 16384
    return average * 16


def spec_about(value, level, ratio):
    return sat(level + spec_round(Fraction((value - level) * ratio, 4096)), 32)


def spec_product(coef, operand):
    return sat(spec_round(Fraction(coef * operand, 1 << 20)), 32)


def spec_partial(coefs, errors, outputs):
    b0, b1, b2, b3, a1, a2, a3 = coefs
    total = 0
    for coef, operand in ((b1, errors[0] * 256), (b2, errors[1] * 256), (b3, errors[2] * 256),
                          (a2, outputs[1]), (a3, outputs[2]), (a1, outputs[0])):
        total = sat(total + spec_product(coef, operand), 32)
    return total


class RuleRail:
    """Steps 1 to 8 and the rescale, in the order the rule gives them."""

    def __init__(self, start=None):
        level = 0 if start is None else start * 16384
        self.errors = [0, 0, 0]
        self.outputs = [level] * 3
        self.preset = None if start is None else level
        self.average = 0 if start is None else start * 1024
        self.count = None
        self.pinning = False
        self.record = False

    def step(self, error, coefs, cfg, count, soft_start, setpoint=0, vin_gain=0, valley=0):
        error = sat(error, 16)
        scaled = spec_normalize(error, count)
        changed = self.count is not None and spec_gain(count) != spec_gain(self.count)
        output_error = spec_normalize(error, self.count) if changed else scaled
        partial = self.preset if self.preset is not None else spec_partial(coefs, self.errors, self.outputs)
        self.preset = None
        output = sat(partial + spec_product(coefs[0], output_error * 256), 32)
        low, high = cfg.dmin * 16384, cfg.dmax * 16384
        entered = scaled
        self.pinned = False
        if cfg.dmin > cfg.dmax:
            history = high
        elif output > high and output_error > 0 and (soft_start or self.pinning):
            history, self.pinned = high, True
        elif output < low and output_error < 0 or output > high and output_error > 0:
            history, entered = partial, 0
        else:
            history = output
        if self.pinned or cfg.dmin > cfg.dmax and output_error > 0:
            self.pinning = True
        elif output_error <= 0 and output <= high:
            self.pinning = False
        boost = 0
        if cfg.boost_enable and abs(error) > cfg.boost_threshold:
            boost = (abs(error) - cfg.boost_threshold) * 2**cfg.boost_shift * (1 if error > 0 else -1)
        clamped = min(max(output, low), high)
        duty = min(max(math.floor(Fraction(clamped, 16384)) + boost, cfg.dmin), cfg.dmax)
        errors = [entered] + self.errors[:2]
        outputs = [history] + self.outputs[:2]
        if changed:
            ratio = spec_ratio(self.count, count)
            errors = [entered] + [spec_scale(value, ratio) for value in errors[1:]]
            level = spec_level(setpoint, vin_gain, self.average)
            outputs = [spec_about(value, level, ratio) for value in outputs]
        self.errors, self.outputs = errors, outputs
        counts = cfg.dmin <= cfg.dmax and low <= output <= high and boost == 0
        if counts and (soft_start or valley == 1 or not self.record):
            self.average += math.floor(Fraction(duty * 1024 - self.average, 256))
        if counts and not soft_start and valley == 1 and -16 <= error <= 16:
            self.record = True
        self.count = count
        return output_error, output, duty


def run_rail(errors, counts, coefs, cfg, start=None, soft=0):
    """Outputs of a rail from a preset start, the first soft outputs handed over in soft start."""
    rail = CompensatorRail()
    if start is not None:
        rail.preset(start)
    return [rail.step(error, coefs, cfg, count, number < soft)
            for number, (error, count) in enumerate(zip(errors, counts))]


INTEGRATOR = [1 << 20, 0, 0, 0, 1 << 20, 0, 0]


def test_gain_change():
    wide = CompConfig(dmin=0, dmax=0xE000, period=600)

    # Every pair of driving counts, Nd 0 as 1, from a history away from R
    wrong = []
    rescaled = []
    for before in range(13):
        for count in range(13):
            rail = CompensatorRail()
            rail.preset(4369)
            for error in (40, -25, 60):
                rail.step(error, COEFS, wide, before, True)
            errors, outputs, level = list(rail.errors), list(rail.outputs), rail.average * 16
            result = rail.step(0, COEFS, wide, count)
            change = max(before, 1) != max(count, 1)
            ratio = spec_ratio(before, count) if change else 4096
            history = spec_partial(COEFS, errors, outputs)
            if change:
                expected_errors = (0, spec_scale(errors[0], ratio), spec_scale(errors[1], ratio))
                expected_outputs = tuple(spec_about(y, level, ratio) for y in [history] + outputs[:2])
            else:
                expected_errors = (0, errors[0], errors[1])
                expected_outputs = (history, outputs[0], outputs[1])
            if (result.changed, result.ratio, result.level, result.next_errors, result.next_outputs) != \
                    (change, ratio, level, expected_errors, expected_outputs):
                wrong.append((before, count))
            if change:
                rescaled.append(result.ratio)
    expect(not wrong, f"change flag, r and rescale for every pair of counts, wrong {wrong[:4]}")
    expect(len(rescaled) == 154 and min(rescaled) == 341 and max(rescaled) == 49152,
           "154 pairs rescale, r from 341 to 49152")

    # The first output after a clear or a preset has no gain before it
    rail = CompensatorRail()
    rail.step(0, COEFS, wide, 4)
    rail.clear()
    expect(not rail.step(0, COEFS, wide, 1).changed, "first output after a clear")
    expect(rail.step(0, COEFS, wide, 2).changed, "second output after a clear")
    rail.clear()
    rail.preset(4369)
    expect(not rail.step(0, COEFS, wide, 7, True).changed, "first output of a preset start")
    expect(rail.step(0, COEFS, wide, 7, True).ratio == 4096, "same count, no rescale")
    rail.step(0, COEFS, wide, 2)
    rail.clear()
    expect(rail.last_count is None and rail.average == 0, "clear drops the count and the average")

    # A change on output 1 rescales y[0] and both copies of Y0, and output 2 reads them
    rail = CompensatorRail()
    rail.preset(4369)
    rail.step(0, COEFS, wide, 4, True)
    errors, outputs, level = list(rail.errors), list(rail.outputs), rail.average * 16
    result = rail.step(25, COEFS, wide, 1, True)
    history = min(max(sat(spec_partial(COEFS, errors, outputs) + spec_product(COEFS[0], spec_normalize(25, 4) * 256),
                          32), 0), 0xE000 << 14)
    expected = tuple(spec_about(y, level, 16384) for y in (history, 4369 << 14, 4369 << 14))
    expect(result.next_outputs == expected, "y[0] and Y0 rescaled on output 1")
    following = rail.step(0, COEFS, wide, 1, True)
    expect(following.partial == spec_partial(COEFS, result.next_errors, expected), "output 2 reads the rescaled Y0")


def test_output_error():
    # b0 of 1.0 alone, so u[n] is f[n] << 8
    wide = CompConfig(dmin=0, dmax=0xE000, period=600)
    rail = CompensatorRail()
    rail.step(0, INTEGRATOR, wide, 4)
    result = rail.step(100, [1 << 20] + [0] * 6, wide, 1)
    expect(result.output_error == 300 << 8 and result.normalized == 1200 << 8, "f at the old gain, e' at the new")
    expect(result.output == 300 << 16 and result.duty == 1200, "b0 takes f")
    expect(result.next_errors[0] == 1200 << 8, "e' at the new gain enters the history")
    result = rail.step(100, [1 << 20] + [0] * 6, wide, 1)
    expect(result.output_error == 1200 << 8 and not result.changed, "f is e' without a change")

    # Fractions of a code reach u. Three codes at Nd 5 after Nd 7 give f = 3 * 7022 / 16 and
    # e' = 3 * 9830 / 16, rounded to 1317 and 1843 (5.14 and 7.20 codes).
    rail = CompensatorRail()
    rail.step(0, INTEGRATOR, wide, 7)
    result = rail.step(3, [1 << 20] + [0] * 6, wide, 5)
    expect(result.output_error == 1317 and result.normalized == 1843, "f and e' with 8 fraction bits")
    expect(result.output == 1317 << 8, "b0 takes f << 8")

    # Both scalings saturate on their own, at 2^23 - 1 and -2^23
    rail = CompensatorRail()
    rail.step(0, INTEGRATOR, wide, 2)
    result = rail.step(3000, [1 << 20] + [0] * 6, wide, 1)
    expect(result.output_error == 18000 << 8 and result.normalized == (1 << 23) - 1, "e' saturates, f does not")
    result = rail.step(-1500, [1 << 20] + [0] * 6, wide, 12)
    expect(result.output_error == -18000 << 8 and result.normalized == -1500 << 8, "f at Nd 1 after the change to 12")
    rail = CompensatorRail()
    rail.step(0, INTEGRATOR, wide, 12)
    result = rail.step(-2800, [1 << 20] + [0] * 6, wide, 1)
    expect(result.output_error == -2800 << 8 and result.normalized == -(1 << 23), "e' saturates low at r = 49152")


def test_freeze():
    # An integrator (b0 and a1 of 1.0), so p[n] = y[n-1], started at 4096 (Y0 = 2^26)
    limits = CompConfig(dmin=0x0800, dmax=0x2000, period=600)
    start = 4096 << 14

    def rail_at_start():
        rail = CompensatorRail()
        rail.preset(4096)
        rail.step(0, INTEGRATOR, limits, 12, True)
        return rail

    rail = rail_at_start()
    result = rail.step(2000, INTEGRATOR, limits, 12)
    expect(result.frozen and result.output == start + (2000 << 16), "u above DMAX with f > 0 freezes")
    expect(result.next_outputs[0] == start and result.next_errors[0] == 0, "frozen at DMAX: p[n] and 0")
    expect(result.duty == 0x2000, "frozen at DMAX traces DMAX")
    result = rail.step(-2000, INTEGRATOR, limits, 12)
    expect(result.frozen and result.next_outputs[0] == start and result.next_errors[0] == 0,
           "frozen at DMIN: p[n] and 0")
    expect(result.duty == 0x0800, "frozen at DMIN traces DMIN")
    result = rail.step(100, INTEGRATOR, limits, 12)
    expect(not result.frozen and result.next_outputs[0] == start + (100 << 16), "inside the limits y = u")

    # With a full set, the frozen history is exactly p[n] and the b-history keeps the zero input
    rail = CompensatorRail()
    rail.preset(4096)
    for error in (5, -3, 8):
        rail.step(error, COEFS, limits, 4, True)
    errors, outputs = list(rail.errors), list(rail.outputs)
    result = rail.step(900, COEFS, limits, 4)
    expect(result.frozen and result.next_outputs == (spec_partial(COEFS, errors, outputs),) + tuple(outputs[:2]),
           "frozen output of a full set enters as p[n]")
    expect(result.next_errors == (0, errors[0], errors[1]), "frozen error enters as 0")

    # Beyond a limit with the error pointing back, or no error, the history is not clamped
    lowered = CompConfig(dmin=0x0800, dmax=0x0C00, period=600)
    rail = rail_at_start()
    result = rail.step(-10, INTEGRATOR, lowered, 12)
    expect(not result.frozen and result.next_outputs[0] == start - (10 << 16), "above DMAX with f < 0, y = u")
    expect(result.duty == 0x0C00, "and the duty at DMAX")
    raised = CompConfig(dmin=0x1400, dmax=0x2000, period=600)
    rail = rail_at_start()
    result = rail.step(10, INTEGRATOR, raised, 12)
    expect(not result.frozen and result.next_outputs[0] == start + (10 << 16), "below DMIN with f > 0, y = u")
    result = rail.step(0, INTEGRATOR, raised, 12)
    expect(not result.frozen and result.next_outputs[0] == start + (10 << 16), "f = 0 never freezes")


def test_pinning():
    # An integrator started at 4096 (Y0 = 67108864) with lo = 33554432 and hi = 134217728. At
    # Nd 12 an error of e codes adds e << 16 to u and enters as e << 8.
    limits = CompConfig(dmin=0x0800, dmax=0x2000, period=600)
    raised = CompConfig(dmin=0x0800, dmax=0x2400, period=600)
    lowered = CompConfig(dmin=0x0800, dmax=0x1F00, period=600)
    crossed = CompConfig(dmin=0x5000, dmax=0x4000, period=600)
    start = 4096 << 14
    high = 0x2000 << 14
    crossed_high = 0x4000 << 14

    def soft_rail(cfg=limits):
        rail = CompensatorRail()
        rail.preset(4096)
        rail.step(0, INTEGRATOR, cfg, 12, True)
        return rail

    def pinned_rail():
        rail = soft_rail()
        rail.step(2000, INTEGRATOR, limits, 12, True)
        return rail

    # Soft start above DMAX with f > 0 is pinned: y = hi and e' enters
    rail = soft_rail()
    result = rail.step(2000, INTEGRATOR, limits, 12, True)
    expect(result.pinned and result.pinning and not result.frozen and result.output == 198180864,
           "soft start above DMAX is pinned")
    expect(result.next_outputs == (high, start, start) and result.next_errors == (512000, 0, 0),
           "pinned: hi and e' 512000 enter")
    expect(result.duty == 0x2000, "and traces DMAX")

    # Pinning goes on into run, u = hi + (100 << 16) = 140771328
    result = rail.step(100, INTEGRATOR, limits, 12, False)
    expect(result.pinned and result.output == 140771328 and result.next_outputs == (high, high, start) and
           result.next_errors == (25600, 512000, 0), "pinned in run while pinning")

    # With DMAX raised to 0x2400 (hi 150994944) the next two outputs, 140771328 and 144048128,
    # enter unclamped with duties 8592 and 8792, and the rail is still pinning. Back at 0x2000,
    # u = 150601728 is pinned.
    rail = pinned_rail()
    below = [rail.step(error, INTEGRATOR, raised, 12, False) for error in (100, 50)]
    expect([(r.history, r.duty, r.pinned, r.frozen, r.pinning) for r in below] ==
           [(140771328, 8592, False, False, True), (144048128, 8792, False, False, True)],
           "outputs below hi with f > 0 keep the rail pinning")
    result = rail.step(100, INTEGRATOR, limits, 12, False)
    expect(result.pinned and result.output == 150601728 and result.next_outputs[0] == high and
           result.next_errors[0] == 25600 and result.duty == 0x2000, "pinned again after outputs below hi")

    # f = 0 ends pinning below hi, so u = 147324928 then freezes at p[n] = 140771328, twice
    rail = pinned_rail()
    rail.step(100, INTEGRATOR, raised, 12, False)
    result = rail.step(0, INTEGRATOR, raised, 12, False)
    expect(not result.pinning and not result.frozen and result.history == 140771328, "f = 0 ends pinning")
    for _ in range(2):
        result = rail.step(100, INTEGRATOR, limits, 12, False)
        expect(result.frozen and not result.pinned and result.output == 147324928 and
               result.next_outputs[0] == 140771328 and result.next_errors[0] == 0,
               "a run excursion after f = 0 freezes")

    # f = 0 at u = hi, which is not above hi, ends it too, so e = 5 then freezes at hi
    rail = pinned_rail()
    result = rail.step(0, INTEGRATOR, limits, 12, False)
    expect(not result.pinned and not result.pinning and result.output == high and result.history == high,
           "u = hi is not above hi")
    result = rail.step(5, INTEGRATOR, limits, 12, False)
    expect(result.frozen and result.next_outputs[0] == high and result.next_errors[0] == 0,
           "a run excursion after u = hi freezes")

    # f < 0 ends it (u = hi - (10 << 16) = 133562368, duty 8152), and the next excursion in run
    # freezes at p[n] = 133562368 with 0 entering, twice
    rail = pinned_rail()
    result = rail.step(-10, INTEGRATOR, limits, 12, False)
    expect(not result.pinning and not result.frozen and result.history == 133562368 and result.duty == 8152 and
           result.next_errors[0] == -2560, "f < 0 ends pinning")
    for _ in range(2):
        result = rail.step(2000, INTEGRATOR, limits, 12, False)
        expect(result.frozen and not result.pinned and result.next_outputs[0] == 133562368 and
               result.next_errors[0] == 0 and result.duty == 0x2000, "a run excursion after f < 0 freezes")

    # f < 0 above a lowered DMAX (hi 130023424) enters u = 133562368 unclamped with duty 0x1F00
    # and keeps the rail pinning, so the next output, u = 140115968, is pinned
    rail = pinned_rail()
    result = rail.step(-10, INTEGRATOR, lowered, 12, False)
    expect(result.pinning and not result.pinned and not result.frozen and result.history == 133562368 and
           result.next_errors[0] == -2560 and result.duty == 0x1F00,
           "f < 0 above hi enters unclamped and keeps pinning")
    result = rail.step(100, INTEGRATOR, lowered, 12, False)
    expect(result.pinned and result.output == 140115968 and result.next_outputs[0] == 130023424 and
           result.next_errors[0] == 25600 and result.duty == 0x1F00, "pinned after f < 0 above hi")

    # f = 0 above the lowered DMAX, a sample read at the target, enters u = 134217728 with 0 and
    # keeps pinning, so u = 140771328 next is pinned rather than frozen at 134217728
    rail = pinned_rail()
    result = rail.step(0, INTEGRATOR, lowered, 12, False)
    expect(result.pinning and not result.pinned and not result.frozen and result.history == high and
           result.next_errors[0] == 0 and result.duty == 0x1F00, "f = 0 above hi keeps pinning")
    result = rail.step(100, INTEGRATOR, lowered, 12, False)
    expect(result.pinned and result.output == 140771328 and result.next_outputs[0] == 130023424 and
           result.next_errors[0] == 25600, "pinned after f = 0 above hi")

    # Under the lowered DMAX, e = -10, 0 and -60 give u = 133562368, 133562368 and 129630208. The
    # first two lie above hi and keep pinning, the third is the first with f <= 0 and u <= hi and
    # ends it, so the excursion after it, u = 136183808, freezes at p[n] = 129630208.
    rail = pinned_rail()
    results = [rail.step(error, INTEGRATOR, lowered, 12, False) for error in (-10, 0, -60)]
    expect([(r.output, r.history, r.pinned, r.frozen, r.pinning) for r in results] ==
           [(133562368, 133562368, False, False, True), (133562368, 133562368, False, False, True),
            (129630208, 129630208, False, False, False)], "the first output with f <= 0 and u <= hi ends pinning")
    result = rail.step(100, INTEGRATOR, lowered, 12, False)
    expect(result.frozen and result.output == 136183808 and result.next_outputs[0] == 129630208 and
           result.next_errors[0] == 0, "and the next run excursion freezes")

    # So does a freeze at DMIN: u = hi - (4000 << 16) lies below lo
    rail = pinned_rail()
    result = rail.step(-4000, INTEGRATOR, limits, 12, False)
    expect(result.frozen and not result.pinning and result.next_outputs[0] == high and result.duty == 0x0800,
           "frozen at DMIN ends pinning")
    result = rail.step(100, INTEGRATOR, limits, 12, False)
    expect(result.frozen and not result.pinned and result.next_errors[0] == 0, "and the next excursion freezes")

    # In soft start, f < 0 ends pinning, and an output at hi with f > 0 that is not pinned does
    # not start it again, so the first run output above hi freezes at hi
    rail = pinned_rail()
    rail.step(-10, INTEGRATOR, limits, 12, True)
    result = rail.step(10, INTEGRATOR, limits, 12, True)
    expect(not result.pinned and not result.pinning and result.history == high, "soft start at hi with f > 0")
    result = rail.step(100, INTEGRATOR, limits, 12, False)
    expect(result.frozen and result.output == 140771328 and result.next_outputs[0] == high,
           "run excursion after an unpinned soft-start output freezes")

    # An excursion that begins in run while not pinning freezes at Y0, and keeps freezing
    rail = soft_rail()
    for _ in range(2):
        result = rail.step(2000, INTEGRATOR, limits, 12, False)
        expect(result.frozen and not result.pinned and not result.pinning and result.next_outputs[0] == start and
               result.next_errors[0] == 0, "an excursion that begins in run freezes")

    # In soft start, a freeze below DMIN and an output above DMAX with f < 0 as in run
    rail = soft_rail()
    result = rail.step(-4000, INTEGRATOR, limits, 12, True)
    expect(result.frozen and result.next_outputs[0] == start and result.next_errors[0] == 0 and
           result.duty == 0x0800, "soft start frozen below DMIN, the answer is not cut")
    result = rail.step(30, INTEGRATOR, limits, 12, True)
    expect(not result.frozen and result.next_outputs[0] == start + (30 << 16), "inside the limits y = u")
    narrow = CompConfig(dmin=0x0800, dmax=0x0C00, period=600)
    rail = soft_rail(narrow)
    result = rail.step(-10, INTEGRATOR, narrow, 12, True)
    expect(not result.frozen and not result.pinned and result.next_outputs[0] == start - (10 << 16) and
           result.duty == 0x0C00, "soft start above DMAX with f < 0 enters unclamped")

    # A rescale while pinning that leaves the history above DMAX. At the change from Nd 12 to 4
    # f = 25600 and e' = 76800, the output is pinned, and r = 12288 moves hi and Y0 about
    # R = 4369 << 14 to 15838 << 14 and 3550 << 14, while 512000 becomes 1536000. The next output,
    # u = (15838 << 14) + (768 << 8), is pinned again.
    rail = CompensatorRail()
    rail.preset(4096)
    rail.step(0, INTEGRATOR, limits, 12, True, 1600, 11185)
    rail.step(2000, INTEGRATOR, limits, 12, True, 1600, 11185)
    result = rail.step(100, INTEGRATOR, limits, 4, False, 1600, 11185)
    expect(result.changed and result.pinned and result.output_error == 25600 and result.history == high and
           result.ratio == 12288 and result.level == 4369 << 14, "pinned at a change of gain")
    expect(result.next_outputs == (15838 << 14, 15838 << 14, 3550 << 14) and result.next_errors == (76800, 1536000, 0),
           "the pinned history rescaled above DMAX")
    result = rail.step(1, INTEGRATOR, limits, 4, False, 1600, 11185)
    expect(result.pinned and result.output == 259686400 and result.next_outputs[0] == high and
           result.next_errors[0] == 768, "pinned again after the rescale")

    # A rescale while pinning that leaves the history below DMAX. Pinned at Nd 4 with e' = 768000,
    # the change to Nd 12 has f = 76800, u = hi + 19660800 and is pinned, then r = 1365 moves hi to
    # 71581696 + 20873580 = 92455276 and Y0 to 71581696 - 1490580 = 70091116, and 768000 becomes
    # 255938 (255937.5 rounded up). With e = 100 the next six outputs, 92455276 + k (100 << 16),
    # stay below hi and enter unclamped, and the seventh, 138330476, is pinned.
    rail = CompensatorRail()
    rail.preset(4096)
    rail.step(0, INTEGRATOR, limits, 4, True, 1600, 11185)
    rail.step(1000, INTEGRATOR, limits, 4, True, 1600, 11185)
    result = rail.step(100, INTEGRATOR, limits, 12, False, 1600, 11185)
    expect(result.changed and result.pinned and result.output == 153878528 and result.ratio == 1365 and
           result.next_outputs == (92455276, 92455276, 70091116) and result.next_errors == (25600, 255938, 0),
           "the pinned history rescaled below DMAX")
    results = [rail.step(100, INTEGRATOR, limits, 12, False, 1600, 11185) for _ in range(7)]
    expect([r.history for r in results[:6]] == [92455276 + k * (100 << 16) for k in range(1, 7)] and
           not any(r.pinned or r.frozen for r in results[:6]) and all(r.pinning for r in results[:6]) and
           [r.duty for r in results[:6]] == [(92455276 + k * (100 << 16)) >> 14 for k in range(1, 7)],
           "outputs below DMAX after the rescale enter unclamped while pinning")
    expect(results[6].pinned and results[6].output == 138330476 and results[6].history == high,
           "the seventh is pinned again")

    # A clear ends pinning: the zero history gives u = 3000 << 16 above hi, frozen at 0
    rail = pinned_rail()
    rail.clear()
    result = rail.step(3000, INTEGRATOR, limits, 12, False)
    expect(result.frozen and not result.pinned and result.next_outputs[0] == 0, "a clear ends pinning")

    # A ramp down from a pre-charge with the preset off freezes at DMIN. With DMIN 0 every term is
    # 0, so the duty stays 0 until the error turns.
    floor = CompConfig(dmin=0, dmax=0xE000, period=600)
    rail = CompensatorRail()
    rail.preset(preset_duty(1800, 0, floor))
    results = [rail.step(error, COEFS, floor, 12, True) for error in (-200, -150, -100, -60, -30, -10)]
    expect(all(r.frozen and r.duty == 0 for r in results) and rail.outputs == [0] * 3 and rail.errors == [0] * 3,
           "a ramp down with the preset off stays frozen at 0")
    rail = CompensatorRail()
    rail.preset(preset_duty(1800, 11185, floor))
    results = [rail.step(error, INTEGRATOR, floor, 12, True) for error in (-1500, -1500, -1500)]
    expect(results[0].duty == 0 and all(r.frozen for r in results) and rail.outputs[0] == 4915 << 14,
           "a ramp down with the preset on freezes at d0 4915")

    # Crossed limits give y = DMAX and take e', in run and in soft start
    for soft in (False, True):
        rail = CompensatorRail()
        rail.preset(0x4000)
        results = [rail.step(error, INTEGRATOR, crossed, 12, soft) for error in (0, 3000, -3000, 3000)]
        expect(all(r.next_outputs[0] == crossed_high and r.duty == 0x4000 and not r.frozen and not r.pinned
                   for r in results), f"crossed limits give DMAX, soft start {soft}")
        expect([r.next_errors[0] for r in results] == [0, 3000 << 8, -3000 << 8, 3000 << 8],
               f"crossed limits take e', {soft}")
        expect([r.pinning for r in results] == [False, True, False, True],
               f"crossed limits start pinning with f > 0, and f < 0 below their hi ends it, {soft}")

    # Crossed limits come first, so an output under them is not pinned, even with
    # u = hi + (3000 << 16) above their DMAX. With f > 0 the rail goes on pinning, and the next
    # output, u = crossed_high + (100 << 16) = 274989056, is pinned. With f < 0, u = hi - (3000 << 16)
    # lies below their hi and ends pinning, and that output freezes at crossed_high.
    for soft in (False, True):
        rail = pinned_rail()
        result = rail.step(3000, INTEGRATOR, crossed, 12, soft)
        expect(not result.pinned and result.pinning and result.output == 330825728 and
               result.next_outputs[0] == crossed_high and result.next_errors[0] == 768000,
               f"crossed limits while pinning, soft start {soft}")
        result = rail.step(100, INTEGRATOR, limits, 12, False)
        expect(result.pinned and result.output == 274989056 and result.next_outputs[0] == high and
               result.next_errors[0] == 25600, f"pinned after crossed limits with f > 0, soft start {soft}")
        rail = pinned_rail()
        result = rail.step(-3000, INTEGRATOR, crossed, 12, soft)
        expect(not result.pinning and result.output == -62390272 and result.next_outputs[0] == crossed_high and
               result.next_errors[0] == -768000,
               f"crossed limits with f < 0 and u below their hi end pinning, soft start {soft}")
        result = rail.step(100, INTEGRATOR, limits, 12, False)
        expect(result.frozen and result.output == 274989056 and result.next_outputs[0] == crossed_high and
               result.next_errors[0] == 0, f"and the next run excursion freezes, soft start {soft}")

    # Crossed limits with f > 0 start pinning, in run as in soft start and whatever u is. From Y0,
    # e = 10 gives u = 67764224 below their hi and e = 4000 gives u = 329252864 above it. The next
    # output, u = crossed_high + (100 << 16) = 274989056 under the usual limits, is pinned.
    for soft in (False, True):
        for error in (10, 4000):
            rail = soft_rail()
            result = rail.step(error, INTEGRATOR, crossed, 12, soft)
            expect(not result.pinned and result.pinning and result.output == start + (error << 16) and
                   result.next_outputs[0] == crossed_high and result.next_errors[0] == error << 8,
                   f"crossed limits with f > 0 start pinning, e = {error}, soft start {soft}")
            result = rail.step(100, INTEGRATOR, limits, 12, False)
            expect(result.pinned and result.output == 274989056 and result.next_outputs[0] == high and
                   result.next_errors[0] == 25600, f"then a run excursion is pinned, e = {error}, soft start {soft}")

    # Crossed limits with f = 0 or f < 0 do not start it, so the same excursion then freezes
    for soft in (False, True):
        for error in (0, -10):
            rail = soft_rail()
            result = rail.step(error, INTEGRATOR, crossed, 12, soft)
            expect(not result.pinned and not result.pinning and result.next_outputs[0] == crossed_high,
                   f"crossed limits with e = {error} do not pin, soft start {soft}")
            result = rail.step(100, INTEGRATOR, limits, 12, False)
            expect(result.frozen and result.output == 274989056 and result.next_outputs[0] == crossed_high and
                   result.next_errors[0] == 0, f"then a run excursion freezes, e = {error}, soft start {soft}")

    # Crossed limits below the pinned level (DMIN 0x1800, DMAX 0x1000, hi 67108864) with f < 0 and
    # u = 133562368 above their hi keep pinning, so u = 67108864 + (5000 << 16) = 394788864 next is
    # pinned
    low_crossed = CompConfig(dmin=0x1800, dmax=0x1000, period=600)
    rail = pinned_rail()
    result = rail.step(-10, INTEGRATOR, low_crossed, 12, False)
    expect(result.pinning and result.output == 133562368 and result.next_outputs[0] == 67108864 and
           result.next_errors[0] == -2560, "crossed limits with f < 0 above their hi keep pinning")
    result = rail.step(5000, INTEGRATOR, limits, 12, False)
    expect(result.pinned and result.output == 394788864 and result.next_outputs[0] == high and
           result.next_errors[0] == 1280000, "then pinned under the usual limits")


def test_traced_duty():
    # The duty comes from u clamped to the limits, with the boost on top, whatever enters the history
    boost = CompConfig(dmin=0x0800, dmax=0x1800, boost_enable=1, boost_threshold=20, boost_shift=0, period=600)
    rail = CompensatorRail()
    rail.preset(4096)
    rail.step(0, INTEGRATOR, boost, 12, True)
    result = rail.step(1000, INTEGRATOR, boost, 12)
    expect(result.frozen and result.boost == 980 and result.duty == 0x1800, "frozen at DMAX with boost")
    result = rail.step(-1000, INTEGRATOR, boost, 12)
    expect(result.frozen and result.boost == -980 and result.duty == 0x0800, "frozen at DMIN with boost")
    result = rail.step(50, INTEGRATOR, boost, 12)
    expect(result.duty == 4096 + 200 + 30, "inside the limits, u >> 14 plus boost")

    # A history below DMIN traces DMIN plus the boost
    raised = CompConfig(dmin=0x2000, dmax=0x3000, boost_enable=1, boost_threshold=20, boost_shift=4, period=600)
    result = rail.step(30, INTEGRATOR, raised, 12)
    expect(not result.frozen and result.next_outputs[0] < 0x2000 << 14, "history below DMIN")
    expect(result.duty == 0x2000 + (10 << 4), "duty from DMIN, not from the history")
    result = rail.step(-30, INTEGRATOR, raised, 12)
    expect(result.frozen and result.duty == 0x2000, "negative boost stops at DMIN")

    # Every traced duty is min(max((min(max(u, lo), hi) >>> 14) + b, DMIN), DMAX), from a rule rail
    wide = CompConfig(dmin=0x0400, dmax=0x3000, boost_enable=1, boost_threshold=10, boost_shift=3, period=600)
    swing = [round(600 * math.sin(0.9 * k)) for k in range(80)]
    results = run_rail(swing, [3] * 80, COEFS, wide, 4369, soft=10)
    clamped = [min(max(min(max(r.output, 0x0400 << 14), 0x3000 << 14) // 16384 + r.boost, 0x0400), 0x3000)
               for r in results]
    expect([r.duty for r in results] == clamped, "traced duty from the clamped output")
    expect(any(r.frozen for r in results) and any(r.boost for r in results), "the swing freezes and boosts")


def test_average():
    # Counting run samples before any V, each moving A by ((d << 10) - A) >>> 8. With b0 of 0.25
    # alone the output is 12 e / N duty LSB, formed at the old gain at a change, and only the
    # preset puts a partial sum under output 0.
    wide = CompConfig(dmin=0, dmax=0xE000, period=600)
    narrow = CompConfig(dmin=0, dmax=60, period=600)
    raised = CompConfig(dmin=6, dmax=60, period=600)
    crossed = CompConfig(dmin=61, dmax=60, period=600)
    rail = CompensatorRail()
    rail.preset(1000)
    expect(rail.average == 1000 * 1024, "preset loads d0 << 10")
    average = 1000 * 1024
    samples = (
        (0, 4, wide, 1000, True),
        (1, 4, narrow, 3, True),
        (-2, 4, narrow, 0, False),
        (0, 2, narrow, 0, True),
        (10, 2, narrow, 60, True),
        (11, 2, narrow, 60, False),
        (16, 6, narrow, 60, False),
        (-16, 12, narrow, 0, False),
        (5, 12, raised, 6, False),
        (6, 12, raised, 6, True),
        (40, 12, narrow, 40, True),
        (30, 3, narrow, 30, True),
        (0, 3, crossed, 60, False),
        (0, 3, narrow, 0, True),
    )
    for error, count, cfg, duty, counted in samples:
        level = average * 16
        result = rail.step(error, [1 << 18] + [0] * 6, cfg, count)
        if result.changed:
            expect(result.level == level, f"R is the average after the duty before, {count}")
        if counted:
            average += math.floor(Fraction(duty * 1024 - average, 256))
        expect(result.duty == duty and rail.average == average and result.learning == counted,
               f"average after duty {result.duty} with an error of {error} at Nd {count}")

    # The update rounds toward minus infinity
    quarter = [1 << 18, 0, 0, 0, 1 << 20, 0, 0]
    rail = CompensatorRail()
    rail.preset(1000)
    expect(rail.step(1, quarter, wide, 12).duty == 1001 and rail.average == 1024000 + 4, "one LSB up adds 4")
    expect(rail.step(-1, quarter, wide, 12).duty == 1000 and rail.average == 1024000 + 3, "four below takes 1 off")

    # One sample from A = 3000 with b0 and a1 of 1.0, so u is the partial sum y plus e << 16 at
    # Nd 12. Whatever the duty, A moves or it does not, and the record is set or it is not.
    def after(error, cfg=wide, soft_start=False, valley=0, learned=False, partial=0):
        rail = CompensatorRail()
        rail.average = 3000 << 10
        rail.learned = learned
        rail.outputs = [partial] * 3
        rail.step(error, [1 << 20, 0, 0, 0, 1 << 20, 0, 0], cfg, 12, soft_start, valley=valley)
        return rail.average != 3000 << 10, rail.learned

    # The limits, on u rather than on the traced duty
    limits = CompConfig(dmin=40, dmax=80)
    low, high = 40 << 14, 80 << 14
    expect([after(0, limits, partial=value)[0] for value in (low - 1, low, 60 << 14, high, high + 1)] ==
           [False, True, True, True, False], "u counts from lo to hi")
    expect([after(error, limits)[0] for error in (9, 10, 20, 21, -1)] == [False, True, True, False, False],
           "duties of 36, 40, 80, 84 and a frozen -4 against 40 to 80")
    middle = 2000 << 14
    expect([after(error, partial=middle)[0] for error in (0, 17, -17, 400, -400, -40000)] ==
           [True, True, True, True, True, False], "an error of any size counts while u is inside")
    expect(not any(after(0, CompConfig(dmin=dmin, dmax=dmax), partial=60 << 14)[0]
                   for dmin, dmax in ((80, 40), (61, 60), (0x6000, 0))), "crossed limits never count")

    # Boost
    boost = CompConfig(boost_enable=1, boost_threshold=10, boost_shift=0)
    expect([after(error, boost, valley=1, learned=True, partial=middle)[0] for error in (10, -10, 11, -12, 16)] ==
           [True, True, False, False, False], "a sample with boost does not count")
    expect(after(16, CompConfig(boost_enable=1, boost_threshold=16, boost_shift=4))[0],
           "boost enabled with the error at the threshold counts")

    # V and the record of a counting run sample with V = 1
    expect(after(4, valley=1, learned=True) == (True, True), "a counting run sample with V = 1 moves A")
    expect(after(4, learned=True) == (False, True), "once the record is set, V = 0 holds A")
    expect(after(4) == (True, False), "before the record a run sample with V = 0 moves A")
    expect(after(4, soft_start=True, learned=True) == (True, True), "a soft-start sample with V = 0 moves A")
    expect(after(4, valley=1) == (True, True), "a counting run sample with V = 1 sets the record")
    expect(after(4, soft_start=True, valley=1) == (True, False), "a soft-start sample never sets it")
    expect([after(error, valley=1, partial=middle) for error in (16, -16, 17, -17, 300)] ==
           [(True, True), (True, True), (True, False), (True, False), (True, False)],
           "a counting run sample with V = 1 sets it within 16 codes of the target and moves A at any error")
    expect(after(-300, valley=1, learned=True, partial=middle) == (True, True),
           "after the record V = 1 moves A at -300")
    expect(after(0, limits, valley=1, partial=high + 1) == (False, False), "a run sample above hi does not set it")
    expect(after(-1, limits, valley=1, partial=low) == (False, False), "a run sample frozen below lo does not set it")
    expect(after(0, CompConfig(dmin=80, dmax=40), valley=1, partial=60 << 14) == (False, False),
           "a run sample with crossed limits does not set it")
    expect(after(12, boost, valley=1, partial=middle) == (False, False), "a boosted run sample does not set it")
    expect(after(16, valley=1, learned=True) == (True, True), "a narrow duty of 64 still moves A")

    # A sequence on one rail from duty 2000 with A at 3000: learning before the record, a sample
    # frozen above hi, the record, a hold at V = 0, and a restart that clears the record with A
    capped = CompConfig(dmin=0, dmax=2000, period=600)
    rail = CompensatorRail()
    rail.preset(2000)
    rail.average = 3000 << 10
    moves = []
    for error, soft_start, valley, cfg in ((0, True, 0, wide), (3, True, 1, wide), (2, False, 0, wide),
                                           (40, False, 1, capped), (-1, False, 0, wide), (1, False, 1, wide),
                                           (0, False, 0, wide), (-5, False, 0, wide), (2, False, 1, wide),
                                           (0, False, 0, wide)):
        before = rail.average
        rail.step(error, quarter, cfg, 12, soft_start, valley=valley)
        moves.append(rail.average != before)
    expect(moves == [True, True, True, False, True, True, False, False, True, False],
           f"record set by the sixth sample, {moves}")
    rail.clear()
    expect(rail.average == 0 and not rail.learned, "a clear drops A and the record")
    rail.learned = True
    rail.preset(2000)
    expect(not rail.learned, "a preset starts without the record")

    # A light-load stretch on one phase at duty 1008 (14 codes at Nd 1 with b0 of 1.5) after the
    # rail carried its load with V = 1 keeps that level for a fast add to twelve phases. Before the
    # record, or with V = 1, A follows the stretch down to about 2050.
    light = [1 << 20 | 1 << 19] + [0] * 6
    for learned, valley, low, high in ((True, 0, 4369, 4369), (False, 0, 2000, 2100), (True, 1, 2000, 2100)):
        rail = CompensatorRail()
        rail.average = 4369 << 10
        rail.learned = learned
        rail.last_count = 1
        duties = {rail.step(14, light, wide, 1, valley=valley).duty for _ in range(300)}
        result = rail.step(0, light, wide, 12)
        expect(duties == {1008} and result.changed and low << 14 <= result.level <= high << 14,
               f"fast add after light load rescales about {result.level >> 14}, record {learned}, V {valley}")


def test_level():
    # R = ((max(T - D, 0) * VIN_GAIN) >> 12) << 14 for a legal VIN_GAIN, A << 4 otherwise
    wide = CompConfig(dmin=0, dmax=0xE000, period=600)
    cases = ((1600, 11185, 4369), (-5, 11185, 0), (0, 11185, 0), (4095, 29826, 29818), (1600, 6711, 2621),
             (1175, 16384, 4700), (1600, 6710, None), (1600, 29827, None), (1600, 0, None), (1600, 12, None))
    for setpoint, vin_gain, duty in cases:
        rail = CompensatorRail()
        rail.preset(3000)
        rail.step(0, COEFS, wide, 4, True)
        average = rail.average
        result = rail.step(0, COEFS, wide, 2, False, setpoint, vin_gain)
        expected = average * 16 if duty is None else duty << 14
        expect(result.changed and result.level == expected,
               f"R at T - D {setpoint} and VIN_GAIN {vin_gain}: {result.level}, expected {expected}")

    # The worked example with R from the target: T - D 1600 at 12 V holds 4369 at no load
    rail = CompensatorRail()
    rail.outputs = [16384 << 14] * 3
    rail.last_count = 1
    rail.average = 6400 << 10
    result = rail.step(0, [0, 0, 0, 0, 1 << 20, 0, 0], CompConfig(dmin=0, dmax=0xFFFF), 12, False, 1600, 11185)
    moved = Fraction(result.next_outputs[0], 16384)
    expect(moved == 4369 + Fraction(12015 * 341, 4096), "16384 about 4369 with r = 341, the average unused")


def test_rescale_saturation():
    zero = [0] * 7
    wide = CompConfig(dmin=0, dmax=0xE000, period=600)

    # r = 49152 (12 to 1) from a history far outside the limits
    rail = CompensatorRail()
    rail.errors = [30000 << 8, -3000 << 8, 5 << 8]
    rail.outputs = [(1 << 31) - 1000, -(1 << 31), 1 << 30]
    rail.last_count = 12
    rail.average = 4369 << 10
    result = rail.step(0, zero, wide, 1)
    level = (4369 << 10) * 16
    expect(result.ratio == 49152, "r 12 to 1")
    expect(result.next_errors == (0, (1 << 23) - 1, -(1 << 23)), "errors saturate at r = 49152")
    expect(result.next_outputs == (spec_about(0, level, 49152), (1 << 31) - 1, -(1 << 31)),
           "outputs saturate at r = 49152")
    expect(result.next_outputs[0] == -11 * level, "a zero output moves to R - 12 R")

    # r = 341 (1 to 12) needs the full width of y - R
    rail = CompensatorRail()
    rail.errors = [(1 << 23) - 1, -(1 << 23), 0]
    rail.outputs = [-(1 << 31), (1 << 31) - 1, -(1 << 31) + 5]
    rail.last_count = 1
    rail.average = 0xE000 << 10
    result = rail.step(0, zero, wide, 12)
    level = 0xE000 << 14
    expect(result.ratio == 341, "r 1 to 12")
    expect(result.next_errors == (0, 698368, -698368), "errors at r = 341, 2^23 * 341 / 4096 rounded")
    expect(result.next_outputs == tuple(spec_about(y, level, 341) for y in (0, -(1 << 31), (1 << 31) - 1)),
           "outputs at r = 341 from 33-bit differences")
    expect(result.next_outputs[1] == 682524672, "-2^31 about R = 0xE000 << 14")

    # Worked example of the rule: R at 6400, a history at 16384 and twelve phases added
    rail = CompensatorRail()
    rail.outputs = [16384 << 14] * 3
    rail.last_count = 1
    rail.average = 6400 << 10
    result = rail.step(0, [0, 0, 0, 0, 1 << 20, 0, 0], CompConfig(dmin=0, dmax=0xFFFF), 12)
    moved = Fraction(result.next_outputs[0], 16384)
    expect(abs(moved - 7232) < 1 and moved == 6400 + Fraction(9984 * 341, 4096),
           "16384 about 6400 with r = 341 gives about 7232")

    # Four phases added to one at an error of 41 codes, with A at 4700 and y at 5300, 5200 and 5100.
    # The a-terms 2 y[n-1] - y[n-2] make p[n] = 5300 << 14.
    rail = CompensatorRail()
    rail.errors = [432 << 8, 360 << 8, 0]
    rail.outputs = [5200 << 14, 5100 << 14, 5000 << 14]
    rail.last_count = 1
    rail.average = 4700 << 10
    result = rail.step(41, [0, 0, 0, 0, 2 << 20, -(1 << 20), 0], wide, 4)
    expect(result.output_error == 492 << 8 and result.normalized == 123 << 8, "f 492 and e' 123 at the add")
    expect(result.next_errors == (123 << 8, 108 << 8, 90 << 8), "errors 432 and 360 become 108 and 90")
    expect(result.next_outputs == (4850 << 14, 4825 << 14, 4800 << 14), "5300, 5200 and 5100 about 4700")

    # A release on two phases: e = -60 below DMIN freezes with the b0 of 4231252
    rail = CompensatorRail()
    rail.outputs = [4600 << 14] * 3
    rail.last_count = 2
    result = rail.step(-60, [4231252, 0, 0, 0, 1 << 20, 0, 0], wide, 2)
    expect(result.output == -19836770 and result.frozen and result.duty == 0, "u -19836770 is frozen")
    expect(result.next_outputs[0] == 75366400 and result.next_errors[0] == 0, "p[n] 75366400 and 0 enter")


def test_recursion():
    # After a change the next partial sum is R + r (p - R), p being the partial sum that the history
    # at the old gain would have given, to within the rounding of the rescale and of the products.
    # R comes from the average, or from T - D 1600 at 12 V.
    limits = CompConfig(dmin=0, dmax=0xE000, period=600)
    checked = 0
    for before, count, error in ((1, 4, 30), (4, 1, -20), (12, 1, 50), (1, 12, -4), (3, 7, 12), (2, 5, 900)):
        for vin_gain in (0, 11185):
            rail = CompensatorRail()
            rail.preset(4369)
            for number, value in enumerate((0, 120, -80, 60, 40)):
                rail.step(value, COEFS, limits, before, number == 0)
            errors, outputs = list(rail.errors), list(rail.outputs)
            level = spec_level(1600, vin_gain, rail.average)
            result = rail.step(error, COEFS, limits, count, False, 1600, vin_gain)
            ratio = spec_ratio(before, count)
            scaled = 0 if result.frozen else spec_normalize(error, before)
            partial = spec_partial(COEFS, errors, outputs)
            history = partial if result.frozen else sat(partial + spec_product(COEFS[0], scaled * 256), 32)
            old = spec_partial(COEFS, [scaled] + errors[:2], [history] + outputs[:2])
            expected = level + Fraction(ratio, 4096) * (old - level)
            following = rail.step(0, COEFS, limits, count, False, 1600, vin_gain).partial
            b0, b1, b2, b3, a1, a2, a3 = COEFS
            newest = abs(result.next_errors[0] - Fraction(ratio, 4096) * scaled)
            bound = (abs(b1) * newest + (abs(b2) + abs(b3)) / 2) / 4096 + (abs(a1) + abs(a2) + abs(a3)) / 2**21 \
                + 3 + 3 * ratio / 4096
            label = f"{before} to {count}, VIN_GAIN {vin_gain}"
            expect(abs(following - expected) <= bound, f"recursion after {label}: "
                   f"{following} against {float(expected):.0f}, bound {float(bound):.0f}")
            expect(abs(old - expected) > 10 * bound, f"a history left alone would be found, {label}")
            checked += result.frozen
    expect(checked == 2, "one of the changes freezes")


def test_rule_rail():
    # Random limits, counts, soft-start flags, boost, T - D, VIN_GAIN, V and errors
    # near the target against the rule written out above, with a few errors large enough to
    # saturate e' or f
    generator = random.Random(7)
    mismatches = 0
    frozen = changed = from_target = soft_frozen = soft_pinned = run_pinned = ended = refrozen = 0
    kept = excluded = far = recorded = unrecorded = survived = repinned = 0
    crossed_start = turned_above = pinned_after_turn = 0

    def differs(result, expected, model, rule):
        return (result.output_error, result.output, result.duty) != expected or \
            list(result.next_errors) != rule.errors or list(result.next_outputs) != rule.outputs or \
            model.average != rule.average or model.learned != rule.record or result.pinned != rule.pinned or \
            model.pinning != rule.pinning

    for run in range(100):
        start = generator.choice((None, 0, 2000, 4369, 12000))
        model = CompensatorRail()
        if start is not None:
            model.preset(start)
        rule = RuleRail(start)
        count = generator.randint(0, 12)
        vin_gain = generator.choice((0, 6710, 6711, 11185, 22369, 29826, 29827))
        valley = generator.randint(0, 1)
        for number in range(60):
            if generator.random() < 0.15:
                count = generator.randint(0, 12)
            if generator.random() < 0.05:
                vin_gain = generator.choice((0, 6711, 11185, 29826, 29827))
            if generator.random() < 0.2:
                valley = 1 - valley
            dmin, dmax = sorted(generator.sample(range(0, 0x6000, 0x200), 2))
            if generator.random() < 0.05:
                dmin, dmax = dmax, dmin
            cfg = CompConfig(dmin=dmin, dmax=dmax, boost_enable=generator.random() < 0.3,
                             boost_threshold=generator.choice((8, 16, 40)), boost_shift=2, period=600)
            error = round(generator.gauss(0, 150)) if generator.random() < 0.5 else generator.randint(-18, 18)
            if generator.random() < 0.03:
                error = generator.randint(-40000, 40000)
            setpoint = generator.randint(-200, 4095)
            soft = number < 5 or 30 <= number < 36
            learned = model.learned
            was_pinning = model.pinning
            result = model.step(error, COEFS, cfg, count, soft, setpoint, vin_gain, valley)
            expected = rule.step(error, COEFS, cfg, count, soft, setpoint, vin_gain, valley)
            mismatches += differs(result, expected, model, rule)
            frozen += result.frozen
            soft_frozen += soft and result.frozen
            soft_pinned += soft and result.pinned
            run_pinned += not soft and result.pinned
            ended += was_pinning and not soft and not result.pinning
            crossed_start += not was_pinning and result.pinning and cfg.dmin > cfg.dmax
            turned_above += was_pinning and result.pinning and result.output_error <= 0
            inside = dmin <= dmax and dmin << 14 <= result.output <= dmax << 14 and result.boost == 0
            kept += inside and not result.learning
            excluded += abs(error) <= 16 and not inside
            far += abs(error) > 16 and result.learning
            unrecorded += inside and not soft and valley and not learned and abs(error) > 16
            recorded += model.learned and not learned
            changed += result.changed
            from_target += result.changed and 6711 <= vin_gain <= 29826

    # Soft starts under a DMAX below their level that lag a ramp, so the error grows by a fixed
    # step per output, for a few outputs into run and then stays. Pinning goes on into run and
    # ends there. A few outputs have crossed limits or a large error.
    for run in range(100):
        dmax = generator.randrange(0x0200, 0x4000, 0x100)
        dmin = generator.choice((0, dmax // 2))
        start = min(max(generator.choice((0, 2000, 4369, 12000)), dmin), dmax)
        model = CompensatorRail()
        model.preset(start)
        rule = RuleRail(start)
        slope = generator.randint(1, 40)
        soft_outputs = generator.randint(2, 10)
        ramp_end = soft_outputs + generator.randint(0, 8)
        count = generator.randint(0, 12)
        vin_gain = generator.choice((0, 11185))
        over = False
        dipped = False
        turned = False
        for number in range(30):
            if generator.random() < 0.1:
                count = generator.randint(0, 12)
            error = slope * min(number + 1, ramp_end) + generator.randint(-1, 1)
            if generator.random() < 0.1:
                error = round(generator.gauss(0, 150))
            cfg = CompConfig(dmin=dmin, dmax=dmax, period=600)
            if generator.random() < 0.03:
                cfg = CompConfig(dmin=dmax + 1, dmax=dmax, period=600)
            soft = number < soft_outputs
            was_pinning = model.pinning
            result = model.step(error, COEFS, cfg, count, soft, 1600, vin_gain)
            expected = rule.step(error, COEFS, cfg, count, soft, 1600, vin_gain)
            mismatches += differs(result, expected, model, rule)
            soft_pinned += soft and result.pinned
            run_pinned += not soft and result.pinned
            ended += was_pinning and not soft and not result.pinning
            crossed_start += not was_pinning and result.pinning and cfg.dmin > cfg.dmax
            pinned_after_turn += turned and result.pinned
            turned = was_pinning and result.pinning and result.output_error <= 0
            turned_above += turned
            refrozen += over and result.frozen and result.output > dmax << 14
            over |= was_pinning and not soft and not result.pinning
            below = was_pinning and not soft and not result.pinned and result.pinning
            survived += below
            repinned += dipped and result.pinned
            dipped = (dipped or below) and result.pinning

    # Soft starts pinned under a fixed lag, with DMAX lowered in run while pinning, so that the
    # history lies above the new DMAX. The sample of that output and a few later ones read the
    # target or a few codes past it.
    for run in range(100):
        dmax = generator.randrange(0x0800, 0x4000, 0x100)
        lowered = dmax - generator.choice((0x40, 0x100, 0x400))
        model = CompensatorRail()
        model.preset(dmax)
        rule = RuleRail(dmax)
        lag = generator.randint(1, 8)
        soft_outputs = generator.randint(2, 8)
        lower_at = soft_outputs + generator.randint(0, 4)
        count = generator.choice((4, 6, 12))
        turned = False
        for number in range(24):
            error = lag
            if number == lower_at or number > lower_at and generator.random() < 0.3:
                error = generator.randint(-3, 0)
            soft = number < soft_outputs
            cfg = CompConfig(dmin=0, dmax=dmax if number < lower_at else lowered, period=600)
            was_pinning = model.pinning
            result = model.step(error, COEFS, cfg, count, soft, 1600, 0)
            expected = rule.step(error, COEFS, cfg, count, soft, 1600, 0)
            mismatches += differs(result, expected, model, rule)
            pinned_after_turn += turned and result.pinned
            turned = was_pinning and result.pinning and result.output_error <= 0
            turned_above += turned
    expect(mismatches == 0, f"model against the rule, {mismatches} mismatches")
    expect(crossed_start > 10 and turned_above > 10 and pinned_after_turn > 10,
           f"crossed limits with f > 0 start pinning ({crossed_start}), outputs above DMAX with f <= 0 keep "
           f"it ({turned_above}) and the next output above DMAX is pinned ({pinned_after_turn})")
    expect(refrozen > 10, f"a run excursion after pinning ended freezes ({refrozen})")
    expect(survived > 10 and repinned > 10,
           f"run outputs not pinned keep the rail pinning ({survived}), which pins again ({repinned})")
    expect(frozen > 50 and changed > 100 and 30 < from_target < changed - 30,
           f"random runs freeze ({frozen}) and rescale ({changed}, {from_target} about T - D)")
    expect(soft_frozen > 10 and soft_pinned > 10 and run_pinned > 10 and ended > 10 and kept > 50 and excluded > 50 and
           far > 50 and recorded > 20 and unrecorded > 20,
           f"soft starts freeze ({soft_frozen}) and pin ({soft_pinned}), pinning goes on in run ({run_pinned}) and "
           f"ends there ({ended}), counting samples keep A ({kept}), "
           f"samples near the target are left out ({excluded}), far ones move A ({far}), "
           f"records set ({recorded}) and left unset by a far sample ({unrecorded})")


def test_rescale_states():
    # An integrator with b0 of 6.25 and a1 of 1.0, so the first sample, 16 codes low at Nd 4,
    # counts and traces 1200. The second sample has e = 0 at Nd 4 or Nd 1, so both candidates
    # trace the same duty, but the Nd 1 one rescales its history by 4 about R = 76800 (A = 4800
    # after the first duty). The third sample at Nd 4 tells them apart: 1200 without the change,
    # and 4785 from y = 76800 + 4 (19660800 - 76800) with it. With VIN_GAIN 6711 latched by the
    # second sample and T - D = 500, R is 819 << 14 instead, and the third duty is 2343 from
    # y = 13418496 + 4 (19660800 - 13418496).
    def replay(last, vin_gain=0, value=1000, droop=0):
        model = TraceModel(1, 4)
        rail = model.rails[0]
        rail.coef[0] = [6553600, 0, 0, 0, 1 << 20, 0, 0]
        cfg = CompConfig(dmin=0, dmax=0x4000, period=600)
        for number, (error, counts) in enumerate(((16, [4]), (0, [4, 1]), (0, [4]))):
            at = 100 * (number + 1)
            rail.pending.append(Sample(at, at + 4, at + 4, value, value + droop + error, [droop], counts, [0], cfg,
                                       at + 19, vin_gain if number == 1 else 0))
        for number, duty in enumerate((1200, 1200, last)):
            model.duty(100 * (number + 1) + 19, 0, duty)
        return model.check

    expect(replay(1200).failed == 0, "the candidate without a change is kept")
    expect(replay(4785).failed == 0, "the candidate with the rescale is kept")
    expect(replay(3000).failed == 1, "a duty that fits neither is found")
    expect(replay(2343, 6711, 500).failed == 0, "the rescale about T - D is kept")
    expect(replay(2343, 6711, 500, 100).failed == 0, "T 600 and D 100 give the same R")
    expect(replay(4785, 6711, 500).failed == 1, "a rescale about A with VIN_GAIN legal is found")
    expect(replay(4785, 6710, 500).failed == 0, "VIN_GAIN 6710 rescales about A")

    # A soft start on a set with b0, b1 and a1 of 1.0, so p[n] = (e'[n-1] << 8) + y[n-1], from
    # samples of 1700 (T of the first loaded from it) and errors 0, 3000, 1 and -100, with DMIN
    # 0x0800 and DMAX 0x2000. When the second output is pinned and the rail goes on pinning into
    # run, the third enters hi with e' = 256, and the fourth traces u = hi + (1 << 16) - (100 << 16),
    # duty 7796. A freeze at run entry would leave hi + (3000 << 16) for a duty of DMAX. When the
    # excursion begins in run, it freezes at Y0, the third traces Y0 + (1 << 16) and the fourth
    # freezes at DMIN.
    def excursion(duties, vin_gain=0, soft=True, steps=None):
        model = TraceModel(1, 4)
        rail = model.rails[0]
        rail.coef[0] = [1 << 20, 1 << 20, 0, 0, 1 << 20, 0, 0]
        steps = steps or ((0, True, 0x2000), (3000, soft, 0x2000), (1, False, 0x2000), (-100, False, 0x2000))
        for number, (error, in_soft_start, dmax) in enumerate(steps):
            at = 100 * (number + 1)
            limits = CompConfig(dmin=0x0800, dmax=dmax, period=600)
            rail.pending.append(Sample(at, at + 4, at + 4, 1700, 1700 + error, [0], [12], [0], limits, at + 19,
                                       vin_gain, number == 0, soft_start=in_soft_start))
        for number, value in enumerate(duties):
            model.duty(100 * (number + 1) + 19, 0, value)
        return model.check.failed

    expect(excursion((0x0800, 0x2000, 0x2000, 7796)) == 0, "a soft-start excursion is pinned into run")
    expect(excursion((0x0800, 0x2000, 0x2000, 0x2000)) == 1, "a freeze at run entry is found")
    expect(excursion((4642, 0x2000, 0x2000, 7796), 11185) == 0, "pinned with the preset on at d0 4642")
    expect(excursion((0x0800, 0x2000, 2052, 0x0800), soft=False) == 0, "an excursion that begins in run freezes")
    expect(excursion((0x0800, 0x2000, 0x2000, 7796), soft=False) >= 1, "pinning that begins in run is found")

    # The same start with DMAX raised to 0x6000 for the third sample, whose u = 330891264 then
    # enters unclamped (duty 20196) while the rail goes on pinning. The fourth, u = 331022336 at
    # DMAX 0x2000, is pinned, and the fifth traces 7796 as above. A freeze of the fourth would leave
    # 330956800 in the history and a fifth duty of DMAX.
    below = ((0, True, 0x2000), (3000, True, 0x2000), (1, False, 0x6000), (1, False, 0x2000), (-100, False, 0x2000))
    expect(excursion((0x0800, 0x2000, 20196, 0x2000, 7796), steps=below) == 0,
           "pinning survives a run output below DMAX")
    expect(excursion((0x0800, 0x2000, 20196, 0x2000, 0x2000), steps=below) == 1,
           "a freeze after a run output below DMAX is found")

    # V known only as 0 or 1 keeps both states. From duty 2000 with A at 3000 and the record set,
    # the first sample (e = 0) holds A with V = 0 and moves it to 3068000 with V = 1. The second
    # halves the driving count and rescales about A, and the third traces 2 y - R, 1000 or 1003.
    def valley_states(last, flags=(0, 1)):
        model = TraceModel(1, 4)
        rail = model.rails[0]
        rail.coef[0] = INTEGRATOR
        start = rail.comps[0]
        start.outputs = [2000 << 14] * 3
        start.average = 3000 << 10
        start.learned = True
        start.last_count = 12
        cfg = CompConfig(dmin=0, dmax=0x4000, period=600)
        for number, count in enumerate((12, 6, 6)):
            at = 100 * (number + 1)
            rail.pending.append(Sample(at, at + 4, at + 4, 1600, 1600, [0], [count], [0], cfg, at + 19,
                                       valley_flags=list(flags) if number == 0 else [0]))
        for number, value in enumerate((2000, 2000, last)):
            model.duty(100 * (number + 1) + 19, 0, value)
        return model.check.failed

    expect(valley_states(1000) == 0 and valley_states(1003) == 0, "either V is kept")
    expect(valley_states(1001) == 1, "a duty that fits neither V is found")
    expect(valley_states(1003, (0,)) == 1 and valley_states(1000, (1,)) == 1, "a known V decides")

    # copy and key carry every part of the state
    rail = CompensatorRail()
    rail.preset(3000)
    rail.step(10, COEFS, CompConfig(), 3, True)
    other = rail.copy()
    expect(other.key() == rail.key() and other.step(5, COEFS, CompConfig(), 7) == rail.step(5, COEFS, CompConfig(), 7),
           "a copy steps as the original")
    other.average += 1
    expect(other.key() != rail.key(), "the average is part of the key")
    other = rail.copy()
    other.last_count = 2
    expect(other.key() != rail.key(), "the last count is part of the key")
    other = rail.copy()
    other.learned = True
    expect(other.key() != rail.key() and other.copy().learned, "the record is part of the key")
    other = rail.copy()
    other.pinning = True
    expect(other.key() != rail.key() and other.copy().pinning, "the pinning state is part of the key")


def test_normalization():
    # e' counts 1/256 of a code
    expect(normalize(100, 12) == 100 << 8 and normalize(-7, 12) == -7 << 8, "N = 12 leaves the error")
    expect(normalize(100, 4) == 300 << 8 and normalize(100, 0) == 1200 << 8, "N = 4 triples, N = 0 acts as 1")
    expect(normalize(1, 5) == 614 and normalize(-1, 5) == -614 and normalize(1, 7) == 439,
           "9830 / 16 and 7022 / 16 to the nearest")
    expect(normalize(4, 5) == 2458 and normalize(-4, 5) == -2457, "4 * 9830 / 16 ends in a half, rounded up")
    expect(normalize(20000, 1) == (1 << 23) - 1 and normalize(-20000, 2) == -(1 << 23), "normalized error saturates")
    expect(normalize(2730, 1) == 2730 * 12 << 8 and normalize(2731, 1) == (1 << 23) - 1,
           "at Nd 1 the largest error kept is 2730 codes")
    expect(list(GAIN_TABLE) == [round(4096 * 12 / n) for n in range(1, 13)], "gain table")


def main():
    test_arithmetic()
    test_first_output()
    test_ramp_down_and_boost()
    test_preset()
    test_replay()
    test_hold()
    test_registers()
    test_phase_rule()
    test_skipped_periods()
    test_skips_after_shed()
    test_light_load_count()
    test_light_load_periods()
    test_valley_flags()
    test_trace_ends()
    test_droop_timing()
    test_filter_states()
    test_normalization()
    test_gain_change()
    test_output_error()
    test_freeze()
    test_pinning()
    test_traced_duty()
    test_average()
    test_level()
    test_rescale_saturation()
    test_recursion()
    test_rule_rail()
    test_rescale_states()
    test_dead_phase()
    test_sequencing()
    print(f"{RESULTS['passed']} passed, {RESULTS['failed']} failed")
    return 1 if RESULTS["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
