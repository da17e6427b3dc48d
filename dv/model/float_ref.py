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
from nvr_model import GAIN_ONE, GAIN_TABLE, MAX_PHASES, CompConfig, CompensatorRail, sat

TOLERANCE = 2.0**-12
ERROR_SCALE = 2.0**-14
COEF_SCALE = 2.0**-20
Y_SCALE = 2.0**-30


def float_step(coefs, errors, outputs, error, cfg, count=MAX_PHASES):
    """One sample of lfilter from the fixed-point state, with the same nonlinearities in floating point.

    The new error is scaled by G(N) / 4096 without rounding, the history holds the fixed-point
    normalized errors, and boost works on the raw error as in the design.
    """
    b = np.array(coefs[:4], dtype=float) * COEF_SCALE * ERROR_SCALE
    a = np.concatenate(([1.0], -np.array(coefs[4:], dtype=float) * COEF_SCALE))
    x_past = np.array(errors, dtype=float)
    y_past = np.array(outputs, dtype=float) * Y_SCALE
    state = signal.lfiltic(b, a, y_past, x_past)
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


def replay(case, count=MAX_PHASES):
    """Bit-exact duties and the float reference over one recorded sequence."""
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
        coefs = case.coefs[bank]
        bank = regs["BANK"]

        expected = float_step(coefs, comp.errors, comp.outputs, error, cfg, count)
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
    for path in paths:
        case = read_case(path)
        for count in args.counts:
            fixed, reference = replay(case, count)
            deviation = np.abs(fixed - reference)
            worst = int(np.argmax(deviation)) if len(deviation) else 0
            bad = int(np.count_nonzero(deviation > TOLERANCE))
            passed += len(deviation) - bad
            failed += bad
            if not len(deviation):
                failed += 1
            print(f"{case.name} N={count}: {len(deviation)} duties, largest deviation "
                  f"{deviation.max() * 4096:.4f} x 2^-12 at sample {worst}, {bad} outside")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
