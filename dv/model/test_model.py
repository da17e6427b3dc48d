#!/usr/bin/env python3
"""Self-tests of the reference model."""

import sys

sys.dont_write_bytecode = True

from nvr_model import (GAIN_TABLE, CompConfig, CompensatorRail, Sample, TraceModel, normalize, ontime_of,
                       preset_duty, round20, sat, trim_voltage)

HEADROOM_RAMP = [16384 - 1024 * k for k in range(1, 17)]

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
            rail.preset(preset_duty(raw, gain if expected_gain is None else expected_gain, cfg))
        result = rail.step(target - raw, COEFS, cfg, 4)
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
    for coef, operand in ((coefs[1], second.normalized << 16), (coefs[5], first.history), (coefs[6], 64421888),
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
        duty = rail.step(target - value, COEFS, cfg).duty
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


def clamped_run(errors, counts, coefs, cfg, start=None):
    """The filter with its history clamped at DMIN, written out from steps 1 to 8 with H = 0."""
    history = [0, 0, 0] if start is None else [start << 14] * 3
    past = [0, 0, 0]
    preset = None if start is None else start << 14
    results = []
    for error, count in zip(errors, counts):
        scaled = sat((error * GAIN_TABLE[min(max(count, 1), 12) - 1] + 2048) >> 12, 16)
        if preset is not None:
            partial, preset = preset, None
        else:
            partial = 0
            for coef, operand in zip((coefs[1], coefs[2], coefs[3], coefs[5], coefs[6], coefs[4]),
                                     (past[0] << 16, past[1] << 16, past[2] << 16, history[1], history[2],
                                      history[0])):
                partial = sat(partial + round20(coef * operand), 32)
        output = sat(partial + round20(coefs[0] * (scaled << 16)), 32)
        held = min(max(output, cfg.dmin << 14), cfg.dmax << 14)
        results.append((output, held, min(max(held >> 14, cfg.dmin), cfg.dmax)))
        past = [scaled] + past[:2]
        history = [held] + history[:2]
    return results


def run_rail(errors, counts, coefs, cfg, start=None):
    rail = CompensatorRail()
    if start is not None:
        rail.preset(start)
    return [rail.step(error, coefs, cfg, count) for error, count in zip(errors, counts)]


def test_headroom():
    wide = CompConfig(dmin=0, dmax=0xE000, period=600)
    floor = CompConfig(dmin=0x0800, dmax=0xE000, period=600)
    swing = [round(900 * ((k * 37) % 11 - 5) / 5) for k in range(120)]

    # One gain throughout is the clamp at DMIN, including Nd 0 against Nd 1
    for cfg, counts in ((wide, [4] * 120), (floor, [1, 0] * 60), (floor, [12] * 120)):
        plain = run_rail(swing, counts, COEFS, cfg, 4369)
        clamped = clamped_run(swing, counts, COEFS, cfg, 4369)
        expect([(r.output, r.history, r.duty) for r in plain] == clamped, f"one gain matches the clamp, {counts[:2]}")
        expect(all(r.headroom == 0 for r in plain), f"one gain opens no window, {counts[:2]}")
        expect(any(r.output < cfg.dmin << 14 for r in plain), f"the swing crosses DMIN, {counts[:2]}")

    # Window of 16 outputs, then 16 outputs of ramp
    zero = [0] * 60
    headroom = [r.headroom for r in run_rail(zero, [4] * 5 + [1] * 55, COEFS, wide)]
    expect(headroom == [0] * 5 + [16384] * 16 + HEADROOM_RAMP + [0] * 23, "window of 16, ramp of 16")
    headroom = [r.headroom for r in run_rail(zero, [4] * 5 + [1, 0] * 27 + [1], COEFS, wide)]
    expect(headroom == [0] * 5 + [16384] * 16 + HEADROOM_RAMP + [0] * 23, "Nd 0 and 1 do not restart it")

    # A change inside the window or in the ramp opens a new window
    headroom = [r.headroom for r in run_rail(zero, [4] * 3 + [1] * 5 + [2] * 52, COEFS, wide)]
    expect(headroom == [0] * 3 + [16384] * 5 + [16384] * 16 + HEADROOM_RAMP + [0] * 20, "change in the window")
    headroom = [r.headroom for r in run_rail(zero, [4] * 20 + [3] * 40, COEFS, wide)]
    expect(headroom == [0] * 20 + [16384] * 16 + HEADROOM_RAMP + [0] * 8, "plain change")
    headroom = [r.headroom for r in run_rail(zero, [12] + [6] * 20 + [3] * 39, COEFS, wide)]
    expect(headroom == [0] + [16384] * 16 + HEADROOM_RAMP[:4] + [16384] * 16 + HEADROOM_RAMP + [0] * 7,
           "change in the ramp")

    # The first output after a clear or a preset opens nothing
    rail = CompensatorRail()
    rail.step(0, COEFS, wide, 4)
    rail.clear()
    expect(rail.step(0, COEFS, wide, 1).headroom == 0, "first output after a clear")
    expect(rail.step(0, COEFS, wide, 2).headroom == 16384, "second output after a clear")
    rail.clear()
    rail.preset(4369)
    expect(rail.step(0, COEFS, wide, 7).headroom == 0, "first output of a preset start")
    rail.step(0, COEFS, wide, 2)
    rail.clear()
    expect(rail.headroom == 0 and rail.window == 0 and rail.last_gain is None, "clear drops the window")

    # A fast add under a steady error: the history goes below DMIN and the duty stays at DMIN
    for cfg in (wide, floor):
        errors = [30] * 4 + [-60] * 12 + [20] * 30
        counts = [1] * 4 + [4] * 42
        results = run_rail(errors, counts, COEFS, cfg, 6000)
        clamped = clamped_run(errors, counts, COEFS, cfg, 6000)
        floor_y = cfg.dmin << 14
        below = [n for n, r in enumerate(results) if r.history < floor_y]
        expect(below and min(below) >= 4 and max(below) < 4 + 32, f"history below DMIN {cfg.dmin} in the window")
        expect(all(r.history >= (cfg.dmin - r.headroom) << 14 for r in results), f"headroom bound, DMIN {cfg.dmin}")
        expect(all(r.duty == min(max((min(max(r.output, floor_y), cfg.dmax << 14) >> 14) + r.boost, cfg.dmin),
                                 cfg.dmax) for r in results), f"duty is the clamp's duty of u, DMIN {cfg.dmin}")
        expect(all(r.duty >= cfg.dmin for r in results), f"duty never below DMIN {cfg.dmin}")
        expect([r.duty for r in results[:5]] == [c[2] for c in clamped[:5]],
               f"same duties up to the dive, DMIN {cfg.dmin}")
        expect([r.duty for r in results] != [c[2] for c in clamped], f"later duties differ, DMIN {cfg.dmin}")

    # Crossed limits hold y at DMAX inside a window
    crossed = CompConfig(dmin=0x5000, dmax=0x4000, period=600)
    results = run_rail([-3000] * 20, [4] + [2] * 19, COEFS, crossed)
    expect(all(r.history == 0x4000 << 14 and r.duty == 0x4000 for r in results), "crossed limits give DMAX")
    expect(results[1].headroom == 16384, "crossed limits in a window")

    # Boost on the raw error goes on top of the clamped history
    boost = CompConfig(dmin=0x0800, dmax=0xE000, boost_enable=1, boost_threshold=20, boost_shift=4, period=600)
    results = run_rail([0, 0, -400, -400, 200], [12, 6, 6, 6, 6], [1 << 20, 0, 0, 0, 1 << 20, 0, 0], boost)
    expect(results[3].history < 0x0800 << 14 and results[4].duty == min(max(0x0800 + 180 * 16, 0x0800), 0xE000),
           "boost adds to DMIN, never to the history below it")


def test_headroom_states():
    # An integrator (b0 and a1 of 1.0). The second sample has e = 0 at Nd 4 or Nd 1, so both
    # candidates have the same history and errors and differ only in the window. At e = -200 the
    # Nd 1 candidate goes below 0 in its new window and the Nd 4 one stops at 0, which the fourth
    # duty tells apart.
    def replay(last):
        model = TraceModel(1, 4)
        rail = model.rails[0]
        rail.coef[0] = [1 << 20, 0, 0, 0, 1 << 20, 0, 0]
        cfg = CompConfig(dmin=0, dmax=0x4000, period=600)
        for number, (error, counts) in enumerate(((100, [4]), (0, [4, 1]), (-200, [4]), (100, [4]))):
            at = 100 * (number + 1)
            rail.pending.append(Sample(at, at + 4, at + 4, 1000, 1000 + error, [0], counts, [0], cfg, at + 19))
        for number, duty in enumerate((1200, 1200, 0, last)):
            model.duty(100 * (number + 1) + 19, 0, duty)
        return model.check

    expect(replay(0).failed == 0, "the window candidate is kept")
    expect(replay(1200).failed == 0, "the candidate without a window is kept")
    expect(replay(600).failed == 1, "a duty that fits neither is found")


def test_normalization():
    expect(normalize(100, 12) == 100 and normalize(-7, 12) == -7, "N = 12 leaves the error")
    expect(normalize(100, 4) == 300 and normalize(100, 0) == 1200, "N = 4 triples, N = 0 acts as 1")
    expect(normalize(20000, 1) == 32767 and normalize(-20000, 2) == -32768, "normalized error saturates")
    expect(list(GAIN_TABLE) == [round(4096 * 12 / n) for n in range(1, 13)], "gain table")


def main():
    test_arithmetic()
    test_first_output()
    test_clamps_and_boost()
    test_preset()
    test_replay()
    test_hold()
    test_registers()
    test_phase_rule()
    test_skipped_periods()
    test_trace_ends()
    test_droop_timing()
    test_filter_states()
    test_normalization()
    test_headroom()
    test_headroom_states()
    test_dead_phase()
    test_sequencing()
    print(f"{RESULTS['passed']} passed, {RESULTS['failed']} failed")
    return 1 if RESULTS["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
