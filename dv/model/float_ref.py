#!/usr/bin/env python3
"""Floating-point reference of the compensator and the accuracy check over the recorded sequences."""

import argparse
import glob
import os
import sys

import numpy as np
from scipy import signal

sys.dont_write_bytecode = True

from case_file import read_case
from nvr_model import GAIN_ONE, MAX_PHASES, CompConfig, CompensatorRail, gain_of, preset_duty, sat

TOLERANCE = 2.0**-12
PRESET_GAIN = 11185
# A leaky set takes 1% of 2^20 off a1, so the a-coefficients sum to 0.99
LEAK = 10486
ERROR_SCALE = 2.0**-14
COEF_SCALE = 2.0**-20
Y_SCALE = 2.0**-30

# Headroom below DMIN after a change of gain, in duty units
WINDOW_OUTPUTS = 16
WINDOW_HEADROOM = 0.25
RAMP_STEP = 1.0 / 64

# Driving counts and how many samples each lasts, so windows open, restart and run out
CHANGING = ((1, 40), (4, 10), (12, 35), (2, 5), (2, 20), (6, 50), (0, 20), (1, 30), (3, 25), (8, 3), (5, 60))
FLOOR = 0x0800


def float_step(coefs, errors, outputs, error, cfg, count=MAX_PHASES, preset=None, headroom=0.0):
    """One sample of lfilter from the fixed-point state, with the same nonlinearities in floating point.

    The new error is scaled by G(N) / 4096 without rounding, the history holds the fixed-point
    normalized errors, and boost works on the raw error as in the design. The first output of a
    preset start begins from zi = [Y0, (a2 + a3) Y0, a3 Y0] instead. Returns the history and the duty.
    """
    b = np.array(coefs[:4], dtype=float) * COEF_SCALE * ERROR_SCALE
    a = np.concatenate(([1.0], -np.array(coefs[4:], dtype=float) * COEF_SCALE))
    if preset is None:
        x_past = np.array(errors, dtype=float)
        y_past = np.array(outputs, dtype=float) * Y_SCALE
        state = signal.lfiltic(b, a, y_past, x_past)
    else:
        start = preset * Y_SCALE
        a2, a3 = coefs[5] * COEF_SCALE, coefs[6] * COEF_SCALE
        state = np.array([start, (a2 + a3) * start, a3 * start])
    scaled = float(np.clip(error * gain_of(count) / GAIN_ONE, -32768.0, 32767.0))
    u, _ = signal.lfilter(b, a, [scaled], zi=state)
    u = float(np.clip(u[0], -2.0, 2.0 - Y_SCALE))
    dmin = cfg.dmin / 65536.0
    dmax = cfg.dmax / 65536.0
    history = dmax if dmin > dmax else min(max(u, dmin - headroom), dmax)
    boost = 0.0
    if cfg.boost_enable and abs(error) > cfg.boost_threshold:
        boost = np.sign(error) * (abs(error) - cfg.boost_threshold) * 2.0**cfg.boost_shift / 65536.0
    return history, min(max(max(history, dmin) + boost, dmin), dmax)


class Headroom:
    """Window and ramp after every change of the normalization gain."""

    def __init__(self):
        self.gain = None
        self.left = 0
        self.value = 0.0

    def next(self, count):
        gain = gain_of(count)
        if self.gain is not None and gain != self.gain:
            self.left = WINDOW_OUTPUTS
        self.gain = gain
        if self.left:
            self.left -= 1
            self.value = WINDOW_HEADROOM
        else:
            self.value = max(self.value - RAMP_STEP, 0.0)
        return self.value


def count_schedule(count, length):
    """Driving count of every sample, fixed or from the changing schedule."""
    if count != "changing":
        return [count] * length
    counts = []
    while len(counts) < length:
        for value, run in CHANGING:
            counts += [value] * run
    return counts[:length]


def variant(values, kind):
    """The case's own set, a leaky one, or one with a3 moved into a2"""
    b0, b1, b2, b3, a1, a2, a3 = values
    if kind == "leaky":
        return [b0, b1, b2, b3, a1 - LEAK, a2, a3]
    if kind == "no a3":
        return [b0, b1, b2, b3, a1, a2 + a3, 0]
    return list(values)


def replay(case, count=MAX_PHASES, gain=None, kind=""):
    """Bit-exact duties and histories and the float reference over one recorded sequence, optionally
    from a soft-start preset, on a changed coefficient set or with DMIN raised."""
    coef_sets = {bank: variant(values, kind) for bank, values in case.coefs.items()}
    regs = dict(case.regs)
    if kind == "floor":
        regs["DUTY_LIMIT"] = (regs["DUTY_LIMIT"] & ~0xFFFF) | FLOOR
    pending = {}
    actions = {}
    for sample, text in case.actions:
        actions.setdefault(sample, []).append(text)
    comp = CompensatorRail()
    headroom = Headroom()
    bank = regs["BANK"]
    counts = count_schedule(count, len(case.raw))
    fixed = []
    reference = []
    for number, (raw, target) in enumerate(zip(case.raw, case.target)):
        for text in actions.get(number, []):
            fields = text.split()
            if fields[0] == "reg":
                pending[fields[1]] = int(fields[2], 0)
            else:
                regs.update(pending)
                pending = {}
        cfg = CompConfig.from_regs(regs)
        error = sat(target - raw, 16)
        coefs = coef_sets[bank]
        bank = regs["BANK"]

        start = None
        if gain is not None and number == 0:
            comp.preset(preset_duty(raw, gain, cfg))
            start = comp.preset_sum
        expected = float_step(coefs, comp.errors, comp.outputs, error, cfg, counts[number], start,
                              headroom.next(counts[number]))
        result = comp.step(error, coefs, cfg, counts[number])
        fixed.append((result.history * Y_SCALE, result.duty / 65536.0))
        reference.append(expected)
    return np.array(fixed), np.array(reference)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("cases", nargs="*")
    parser.add_argument("--counts", nargs="+", default=[str(MAX_PHASES), "4", "changing"],
                        help="driving counts N to normalize with, or changing for the schedule")
    args = parser.parse_args()
    counts = [value if value == "changing" else int(value) for value in args.counts]
    here = os.path.dirname(os.path.abspath(__file__))
    paths = args.cases or sorted(p for p in glob.glob(os.path.join(here, "..", "tests", "cases", "*.txt"))
                                 if not os.path.basename(p).startswith("coef_"))
    passed = failed = 0
    if not paths:
        print("no recorded sequences found")
        failed = 1
    # Every sequence also runs from a preset at 12 V, on its own set, a leaky one, one with a3 = 0
    # and with DMIN raised. Duties and histories are both held to the bound.
    starts = [(None, ""), (PRESET_GAIN, ""), (PRESET_GAIN, "leaky"), (PRESET_GAIN, "no a3"), (PRESET_GAIN, "floor")]
    below_total = 0
    for path in paths:
        case = read_case(path)
        for gain, kind in starts:
            label = (", preset" if gain else "") + (f", {kind}" if kind else "")
            for count in counts:
                fixed, reference = replay(case, count, gain, kind)
                if not len(fixed):
                    failed += 1
                    continue
                deviation = np.abs(fixed - reference)
                worst = np.argmax(deviation, axis=0)
                bad = np.count_nonzero(deviation > TOLERANCE, axis=0)
                passed += 2 * len(deviation) - int(bad.sum())
                failed += int(bad.sum())
                dmin = (FLOOR if kind == "floor" else case.regs["DUTY_LIMIT"] & 0xFFFF) / 65536.0
                below = int(np.count_nonzero(fixed[:, 0] < dmin))
                below_total += below
                print(f"{case.name} N={count}{label}: {len(fixed)} outputs, first {fixed[0, 1] * 65536:.0f}, "
                      f"{below} below DMIN, largest deviation {deviation[:, 1].max() * 4096:.4f} x 2^-12 (duty, "
                      f"sample {worst[1]}) and {deviation[:, 0].max() * 4096:.4f} x 2^-12 (history, sample "
                      f"{worst[0]}), {int(bad.sum())} outside")
    print(f"{below_total} histories below DMIN")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
