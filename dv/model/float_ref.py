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
from nvr_model import (AVERAGE_FRAC, AVERAGE_SHIFT, GAIN_ONE, MAX_PHASES, RECORD_ERROR, VIN_GAIN_FRAC, CompConfig,
                       CompensatorRail, gain_of, legal_gain, preset_duty, ratio_of, sat)

TOLERANCE = 2.0**-12
ERROR_TOLERANCE = 0.5
PRESET_GAIN = 11185
# A leaky set takes 1% of 2^20 off a1, so the a-coefficients sum to 0.99
LEAK = 10486
# e' counts 1/256 of a code, and an error term is b (e' << 8) in Q1.30
ERROR_LSB = 256
ERROR_SCALE = 2.0**-22
ERROR_MIN = -2.0**23
ERROR_MAX = 2.0**23 - 1
COEF_SCALE = 2.0**-20
Y_SCALE = 2.0**-30
DUTY_SCALE = 2.0**-16
Y_MIN = -2.0
Y_MAX = 2.0 - Y_SCALE

# Outputs of a preset start handed over in soft start. A ceiling run keeps DMAX at 15/16 of the
# first sample's duty at 12 V for its first 80 outputs, so soft-start outputs are pinned above it
# and the rail goes on pinning into run until the error turns with the output at or below DMAX.
SOFT_OUTPUTS = 50
CEILING_OUTPUTS = 80

# The rail's valley flag V and how many samples each value lasts
VALLEY = ((0, 60), (1, 140), (0, 200), (1, 50), (0, 90))

# Driving counts and how many samples each lasts, so the gain changes up and down, with Nd 0 after 1
CHANGING = ((1, 40), (4, 10), (12, 35), (2, 5), (2, 20), (6, 50), (0, 20), (1, 30), (3, 25), (8, 3), (5, 60))
FLOOR = 0x0800


def float_step(coefs, errors, outputs, error, cfg, count=MAX_PHASES, preset=None, before=None, soft_start=False,
               pinning=False):
    """One sample of lfilter from the fixed-point state, with the same nonlinearities in floating point.

    The new error is scaled by G(N) / 4096 without rounding, the history holds the fixed-point
    normalized errors, and boost works on the raw error as in the design. At a change from the
    count before, the output takes the error at the old gain. The first output of a preset start
    begins from zi = [Y0, (a2 + a3) Y0, a3 Y0] instead. pinning is the fixed-point rail's pinning
    state before the output. Returns y[n] as it enters the history, before any rescale (1.0 is full
    duty), the other history where a freeze or a pin is decided within the tolerance of a limit
    (else None), the duty, whether it counts for the duty average and whether u lies within the
    tolerance of a limit, where rounding may decide that either way.
    """
    b = np.array(coefs[:4], dtype=float) * COEF_SCALE * ERROR_SCALE
    a = np.concatenate(([1.0], -np.array(coefs[4:], dtype=float) * COEF_SCALE))
    x_past = np.array(errors, dtype=float)
    y_past = np.array(outputs, dtype=float) * Y_SCALE
    if preset is None:
        state = signal.lfiltic(b, a, y_past, x_past)
    else:
        start = preset * Y_SCALE
        a2, a3 = coefs[5] * COEF_SCALE, coefs[6] * COEF_SCALE
        state = np.array([start, (a2 + a3) * start, a3 * start])
    partial = float(signal.lfilter(b, a, [0.0], zi=state)[0][0])

    # The partial sum saturates after every addition. Where a step leaves the range we add the
    # products in the design's order, because the zero-input response of lfilter knows no range.
    if preset is None:
        terms = [b[1] * x_past[0], b[2] * x_past[1], b[3] * x_past[2], -a[2] * y_past[1], -a[3] * y_past[2],
                 -a[1] * y_past[0]]
        total = 0.0
        saturated = False
        for term in terms:
            total += min(max(term, Y_MIN), Y_MAX)
            saturated |= not Y_MIN <= term <= Y_MAX or not Y_MIN <= total <= Y_MAX
            total = min(max(total, Y_MIN), Y_MAX)
        if saturated:
            partial = total

    changed = before is not None and gain_of(before) != gain_of(count)
    scaled = float(np.clip(error * gain_of(count) * ERROR_LSB / GAIN_ONE, ERROR_MIN, ERROR_MAX))
    output_error = scaled
    if changed:
        output_error = float(np.clip(error * gain_of(before) * ERROR_LSB / GAIN_ONE, ERROR_MIN, ERROR_MAX))
    u = min(max(partial + b[0] * output_error, Y_MIN), Y_MAX)

    # History: crossed limits, pinned above DMAX, frozen beyond a limit, or u as it is
    dmin = cfg.dmin * DUTY_SCALE
    dmax = cfg.dmax * DUTY_SCALE
    pins = output_error > 0 and (soft_start or pinning)
    frozen = (u < dmin and output_error < 0) or (u > dmax and output_error > 0)
    if dmin > dmax:
        history = dmax
    elif frozen and pins:
        history = dmax
    elif frozen:
        history = partial
    else:
        history = u

    # Rounding may decide a freeze or a pin either way within the tolerance of the limit in the
    # direction of the error, so there the other history is a reference too
    other = None
    near = (output_error < 0 and abs(u - dmin) <= TOLERANCE) or (output_error > 0 and abs(u - dmax) <= TOLERANCE)
    if near and dmin <= dmax:
        other = u if frozen else (dmax if pins else partial)

    boost = 0.0
    if cfg.boost_enable and abs(error) > cfg.boost_threshold:
        boost = np.sign(error) * (abs(error) - cfg.boost_threshold) * 2.0**cfg.boost_shift * DUTY_SCALE
    duty = min(max(min(max(u, dmin), dmax) + boost, dmin), dmax)
    counts = dmin <= dmax and dmin <= u <= dmax and boost == 0
    edge = dmin <= dmax and boost == 0 and min(abs(u - dmin), abs(u - dmax)) <= TOLERANCE
    return history, other, duty, counts, edge


def float_rescale(errors, outputs, history, before, count, setpoint, vin_gain, average):
    """The history after y[n] has entered, scaled by r / 4096 at a change of gain about the no-load
    duty of T - D, or about the duty average (1.0 is full duty) while VIN_GAIN is not legal. Takes
    the fixed-point history from before the output and y[n], and returns the three outputs and
    the two older errors (in LSB of e')."""
    outputs = np.array([history] + list(outputs[:2]), dtype=float) * Y_SCALE
    errors = np.array(errors[:2], dtype=float)
    if before is None or gain_of(before) == gain_of(count):
        return outputs, errors
    ratio = ratio_of(before, count) / GAIN_ONE
    if legal_gain(vin_gain):
        level = max(setpoint, 0) * vin_gain * 2.0**-VIN_GAIN_FRAC * DUTY_SCALE
    else:
        level = average
    return (np.clip(level + (outputs - level) * ratio, Y_MIN, Y_MAX),
            np.clip(errors * ratio, ERROR_MIN, ERROR_MAX))


def count_schedule(count, length):
    """Driving count of every sample, fixed or from the changing schedule."""
    if count != "changing":
        return [count] * length
    return schedule(CHANGING, length)


def schedule(runs, length):
    values = []
    while len(values) < length:
        for value, run in runs:
            values += [value] * run
    return values[:length]


def variant(values, kind):
    """The case's own set, a leaky one, or one with a3 moved into a2"""
    b0, b1, b2, b3, a1, a2, a3 = values
    if kind == "leaky":
        return [b0, b1, b2, b3, a1 - LEAK, a2, a3]
    if kind == "no a3":
        return [b0, b1, b2, b3, a1, a2 + a3, 0]
    return list(values)


def replay(case, count=MAX_PHASES, gain=None, kind=""):
    """Bit-exact duties, histories and duty averages and the float reference over one recorded
    sequence, optionally from a soft-start preset (gain 0 for the preset off), on a changed
    coefficient set, with DMIN raised or under a ceiling. The float reference keeps its own duty
    average, which learns as the rule says from its own duties."""
    coef_sets = {bank: variant(values, kind) for bank, values in case.coefs.items()}
    regs = dict(case.regs)
    if kind == "floor":
        regs["DUTY_LIMIT"] = (regs["DUTY_LIMIT"] & ~0xFFFF) | FLOOR
    limit = regs["DUTY_LIMIT"]
    if kind == "ceiling":
        ceiling = ((case.raw[0] * PRESET_GAIN) >> VIN_GAIN_FRAC) * 15 // 16
        regs["DUTY_LIMIT"] = (ceiling << 16) | (limit & 0xFFFF)
    pending = {}
    actions = {}
    for sample, text in case.actions:
        actions.setdefault(sample, []).append(text)
    comp = CompensatorRail()
    bank = regs["BANK"]
    counts = count_schedule(count, len(case.raw))
    valleys = schedule(VALLEY, len(case.raw))
    average = 0.0
    learned = False
    fixed = []
    reference = []
    frozen = 0
    pinned = 0
    pinned_in_run = 0
    near = 0
    either = 0
    edges = 0
    turned_total = 0
    vin_gain = gain or 0
    for number, (raw, target) in enumerate(zip(case.raw, case.target)):
        for text in actions.get(number, []):
            fields = text.split()
            if fields[0] == "reg":
                pending[fields[1]] = int(fields[2], 0)
            else:
                regs.update(pending)
                pending = {}
        if kind == "ceiling" and number == CEILING_OUTPUTS:
            regs["DUTY_LIMIT"] = limit
        cfg = CompConfig.from_regs(regs)
        error = sat(target - raw, 16)
        coefs = coef_sets[bank]
        bank = regs["BANK"]

        start = None
        if gain is not None and number == 0:
            d0 = preset_duty(raw, gain, cfg)
            comp.preset(d0)
            start = comp.preset_sum
            average = d0 * DUTY_SCALE
        soft_start = gain is not None and number < SOFT_OUTPUTS
        before = (list(comp.errors), list(comp.outputs), comp.last_count)
        history, other, duty, counts_here, edge = float_step(coefs, comp.errors, comp.outputs, error, cfg,
                                                             counts[number], start, before[2], soft_start,
                                                             comp.pinning)
        result = comp.step(error, coefs, cfg, counts[number], soft_start, target, vin_gain, valleys[number])
        outputs, errors = float_rescale(before[0], before[1], result.history, before[2], counts[number], target,
                                        vin_gain, average)

        # Within the tolerance of a limit the duty may count either way, and we follow the
        # decision that lies nearer the fixed-point average and record
        options = [counts_here, not counts_here] if edge else [counts_here]
        candidates = []
        for counted in options:
            moved = average
            if counted and (soft_start or valleys[number] or not learned):
                moved += (duty - average) * 2.0**-AVERAGE_SHIFT
            recorded = learned or (counted and valleys[number] == 1 and not soft_start and abs(error) <= RECORD_ERROR)
            distance = abs(moved - comp.average * 2.0**-AVERAGE_FRAC * DUTY_SCALE) + (recorded != comp.learned)
            candidates.append((distance, moved, recorded, counted != counts_here))
        _, average, learned, turned = min(candidates)
        edges += edge
        turned_total += turned
        frozen += result.frozen
        pinned += result.pinned
        pinned_in_run += result.pinned and not soft_start
        if other is not None:
            near += 1
            if abs(other - result.history * Y_SCALE) < abs(history - result.history * Y_SCALE):
                history = other
                either += 1
        fixed.append((result.duty * DUTY_SCALE, result.history * Y_SCALE, np.array(result.next_outputs) * Y_SCALE,
                       np.array(result.next_errors[1:], dtype=float), comp.average * 2.0**-AVERAGE_FRAC * DUTY_SCALE))
        reference.append((duty, history, outputs, errors, average))
    return fixed, reference, frozen, pinned, pinned_in_run, near, either, edges, turned_total


def deviations(fixed, reference):
    """Largest deviation of the duty, y[n], the rescaled history outputs and errors and the duty
    average, per output."""
    return np.array([[np.max(np.abs(np.subtract(mine, theirs))) for mine, theirs in zip(row, other)]
                     for row, other in zip(fixed, reference)])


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
    # Every sequence also runs from a preset at 12 V, on its own set, a leaky one, one with a3 = 0,
    # with DMIN raised and under a ceiling, and under a ceiling with the preset off. Duties,
    # histories and duty averages are all held to the bound.
    starts = [(None, ""), (PRESET_GAIN, ""), (PRESET_GAIN, "leaky"), (PRESET_GAIN, "no a3"), (PRESET_GAIN, "floor"),
              (PRESET_GAIN, "ceiling"), (0, "ceiling")]
    below_total = 0
    frozen_total = 0
    pinned_total = 0
    pinned_in_run_total = 0
    near_total = 0
    either_total = 0
    edge_total = 0
    turned_sum = 0
    limits = np.array([TOLERANCE, TOLERANCE, TOLERANCE, ERROR_TOLERANCE, TOLERANCE])
    for path in paths:
        case = read_case(path)
        for gain, kind in starts:
            label = {None: "", 0: ", preset off"}.get(gain, ", preset") + (f", {kind}" if kind else "")
            for count in counts:
                fixed, reference, frozen, pinned, pinned_in_run, near, either, edges, turned = replay(case, count,
                                                                                                     gain, kind)
                if not fixed:
                    failed += 1
                    continue
                deviation = deviations(fixed, reference)
                worst = np.argmax(deviation, axis=0)
                bad = np.count_nonzero(deviation > limits, axis=0)
                passed += 5 * len(deviation) - int(bad.sum())
                failed += int(bad.sum())
                dmin = (FLOOR if kind == "floor" else case.regs["DUTY_LIMIT"] & 0xFFFF) * DUTY_SCALE
                below = sum(1 for row in fixed if row[1] < dmin)
                below_total += below
                frozen_total += frozen
                pinned_total += pinned
                pinned_in_run_total += pinned_in_run
                near_total += near
                either_total += either
                edge_total += edges
                turned_sum += turned
                print(f"{case.name} N={count}{label}: {len(fixed)} outputs, first {fixed[0][0] / DUTY_SCALE:.0f}, "
                      f"{below} below DMIN, {frozen} frozen, {pinned} pinned, {near} decided at a "
                      f"limit ({either} the other way), "
                      f"largest deviation {deviation[:, 0].max() * 4096:.4f} x 2^-12 (duty, sample {worst[0]}), "
                      f"{deviation[:, 1].max() * 4096:.4f} x 2^-12 (history, sample {worst[1]}), "
                      f"{deviation[:, 2].max() * 4096:.4f} x 2^-12 (rescaled outputs, sample {worst[2]}), "
                      f"{deviation[:, 3].max():.4f} LSB of e' (rescaled errors, sample {worst[3]}) and "
                      f"{deviation[:, 4].max() * 4096:.4f} x 2^-12 (duty average, sample {worst[4]}), "
                      f"{int(bad.sum())} outside")
    print(f"{below_total} histories below DMIN, {frozen_total} frozen outputs, {pinned_total} pinned outputs "
          f"({pinned_in_run_total} of them in run), "
          f"{near_total} freezes or pins decided within the tolerance of a limit, {either_total} of them the other "
          f"way in fixed point, {edge_total} duties counted or not within the tolerance of a limit, "
          f"{turned_sum} of them the other way")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
