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
from nvr_model import DUTY_SHIFT, GAIN_ONE, GAIN_TABLE, MAX_PHASES, CompConfig, CompensatorRail, preset_duty, sat

TOLERANCE = 2.0**-12
PRESET_GAIN = 11185
# A leaky set takes 1% of 2^20 off a1, so the a-coefficients sum to 0.99
LEAK = 10486
ERROR_SCALE = 2.0**-14
COEF_SCALE = 2.0**-20
Y_SCALE = 2.0**-30


def float_step(coefs, errors, outputs, error, cfg, count=MAX_PHASES, preset=None):
    """One sample of lfilter from the fixed-point state, with the same nonlinearities in floating point.

    The new error is scaled by G(N) / 4096 without rounding, the history holds the fixed-point
    normalized errors, and boost works on the raw error as in the design. The first output of a
    preset start begins from zi = [Y0, (a2 + a3) Y0, a3 Y0] instead.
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
    scaled = float(np.clip(error * GAIN_TABLE[count - 1] / GAIN_ONE, -32768.0, 32767.0))
    u, _ = signal.lfilter(b, a, [scaled], zi=state)
    u = float(np.clip(u[0], -2.0, 2.0 - Y_SCALE))
    dmin = cfg.dmin / 65536.0
    dmax = cfg.dmax / 65536.0
    history = min(max(u, dmin), dmax)
    boost = 0.0
    if cfg.boost_enable and abs(error) > cfg.boost_threshold:
        boost = np.sign(error) * (abs(error) - cfg.boost_threshold) * 2.0**cfg.boost_shift / 65536.0
    return min(max(history + boost, dmin), dmax)


def variant(values, kind):
    """The case's own set, a leaky one, or one with a3 moved into a2"""
    b0, b1, b2, b3, a1, a2, a3 = values
    if kind == "leaky":
        return [b0, b1, b2, b3, a1 - LEAK, a2, a3]
    if kind == "no a3":
        return [b0, b1, b2, b3, a1, a2 + a3, 0]
    return list(values)


def replay(case, count=MAX_PHASES, gain=None, kind=""):
    """Bit-exact duties and the float reference over one recorded sequence, optionally from a
    soft-start preset and on a changed coefficient set."""
    coef_sets = {bank: variant(values, kind) for bank, values in case.coefs.items()}
    regs = dict(case.regs)
    pending = {}
    actions = {}
    for sample, text in case.actions:
        actions.setdefault(sample, []).append(text)
    comp = CompensatorRail()
    bank = regs["BANK"]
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
        expected = float_step(coefs, comp.errors, comp.outputs, error, cfg, count, start)
        result = comp.step(error, coefs, cfg, count)
        fixed.append(result.duty / 65536.0)
        reference.append(expected)
    return np.array(fixed), np.array(reference)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("cases", nargs="*")
    parser.add_argument("--counts", type=int, nargs="+", default=[MAX_PHASES, 4],
                        help="active counts N to normalize with")
    args = parser.parse_args()
    here = os.path.dirname(os.path.abspath(__file__))
    paths = args.cases or sorted(p for p in glob.glob(os.path.join(here, "..", "tests", "cases", "*.txt"))
                                 if not os.path.basename(p).startswith("coef_"))
    passed = failed = 0
    if not paths:
        print("no recorded sequences found")
        failed = 1
    # Every sequence also runs from a preset at 12 V, on its own set, a leaky one and one with a3 = 0
    starts = [(None, ""), (PRESET_GAIN, ""), (PRESET_GAIN, "leaky"), (PRESET_GAIN, "no a3")]
    for path in paths:
        case = read_case(path)
        for gain, kind in starts:
            label = (", preset" if gain else "") + (f", {kind} set" if kind else "")
            for count in args.counts:
                fixed, reference = replay(case, count, gain, kind)
                deviation = np.abs(fixed - reference)
                worst = int(np.argmax(deviation)) if len(deviation) else 0
                bad = int(np.count_nonzero(deviation > TOLERANCE))
                passed += len(deviation) - bad
                failed += bad
                if not len(deviation):
                    failed += 1
                    continue
                print(f"{case.name} N={count}{label}: {len(deviation)} duties, first {fixed[0] * 65536:.0f}, "
                      f"largest deviation {deviation.max() * 4096:.4f} x 2^-12 at sample {worst}, {bad} outside")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
