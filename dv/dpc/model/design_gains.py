#!/usr/bin/env python3
"""Default PI gains of the DPC cap, checked on both limit loops."""

import argparse
import os
import sys

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from dpc_model import PUBLISH_DELAY, RATIO_FLOOR, RATIO_ONE, average_step, pi_step, sats32

# Testbench workload: four domains, eight weighted events
DOMAINS = 4
WEIGHTS = (40, 32, 24, 16, 12, 8, 6, 4)
LEAKAGE = 2000
WINDOW = 4096
FULL_RATE = 1024
LOW_RATE = 339
FULL_ENERGY = DOMAINS * LEAKAGE + DOMAINS * sum(WEIGHTS) * WINDOW
PL1 = FULL_ENERGY * 2 // 3
RAMP_STEP = 1024
RAMP_INTERVAL = 64

# A new cap reaches the edges this many cycles into the next window
CAP_LAG = PUBLISH_DELAY + 3

# Loops and their averages
K1 = 4
K2_CHOICES = (1, 2, 3)
MARGIN_WINDOW = 1024

# Step test in windows, as the testbench runs it
TIME_CONSTANTS = 10
HORIZON = TIME_CONSTANTS << K1
SETTLE = 20
HIGH = HORIZON + 40
LOW = HORIZON

# Targets
OVERSHOOT_LIMIT = 0.05
BAND_LIMIT = 0.02
PM_LIMIT = 45.0
GM_LIMIT = 6.0

SHIFTS = (0, 1, 2)
KP_GRID = range(500, 32501, 500)
KI_GRID = (10, 20, 40, 80, 160, 320, 640, 1280, 2560, 5120)
FREQUENCIES = np.logspace(-5, np.log10(np.pi), 4000)


def ramp(ratio, count, target, cycles):
    """Sum of the effective ratio over some cycles at one target, with the ramp counter."""
    total = 0
    while cycles > 0:
        if target <= ratio:
            if target < ratio:
                total += ratio
                cycles -= 1
                ratio = target
            return total + ratio * cycles, ratio, 0
        run = min(cycles, RAMP_INTERVAL - count)
        total += ratio * run
        cycles -= run
        if count + run == RAMP_INTERVAL:
            ratio = min(target, ratio + RAMP_STEP)
            count = 0
        else:
            count += run
    return total, ratio, count


def window_energy(ratio_sum, rate):
    counts = (ratio_sum >> 16) * rate // 1024
    return DOMAINS * LEAKAGE + DOMAINS * sum(WEIGHTS) * counts


def simulate(kp, ki, shift):
    """A1 and the cap ratio of each window through a step from 50% to 150% of PL1 and back."""
    rates = [LOW_RATE] * SETTLE + [FULL_RATE] * HIGH + [LOW_RATE] * LOW
    average = None
    integrator = RATIO_ONE << 16
    cap = previous = ratio = RATIO_ONE
    count = 0
    averages = []
    caps = []
    for rate in rates:
        head, ratio, count = ramp(ratio, count, previous, CAP_LAG)
        tail, ratio, count = ramp(ratio, count, cap, WINDOW - CAP_LAG)
        energy = window_energy(head + tail, rate)
        previous = cap
        average = energy << 16 if average is None else average_step(average, energy, K1)
        margin = sats32(PL1 - (average >> 16))
        integrator, cap = pi_step(integrator, margin, kp, ki, shift, RATIO_FLOOR)
        averages.append(average >> 16)
        caps.append(cap)
    return averages, caps


def step_figures(kp, ki, shift):
    averages, caps = simulate(kp, ki, shift)
    high = averages[SETTLE:SETTLE + HIGH]
    overshoot = max(high) / PL1 - 1
    band = max(abs(value / PL1 - 1) for value in high[HORIZON:])
    low = caps[SETTLE + HIGH:]
    release = None
    for index in range(LOW):
        if all(cap == RATIO_ONE for cap in low[index:]):
            release = index
            break
    return overshoot, band, release


def plant_gain():
    """Energy per window for one ratio unit of cap at full load."""
    return DOMAINS * sum(WEIGHTS) * WINDOW / RATIO_ONE


def loop_terms(kp, ki, shift, k):
    proportional = kp / 2.0 ** (shift + 16)
    integral = ki / 2.0 ** (shift + 16)
    alpha = 2.0**-k
    lag = CAP_LAG / MARGIN_WINDOW
    return proportional, integral, alpha, lag


def stable(kp, ki, shift, k):
    """Closed-loop poles inside the unit circle."""
    proportional, integral, alpha, lag = loop_terms(kp, ki, shift, k)
    gain = plant_gain() * alpha
    characteristic = np.polynomial.polynomial.polyadd(
        np.polynomial.polynomial.polymul([1, -1], [1, alpha - 1]),
        gain * np.polynomial.polynomial.polymul([proportional + integral, -proportional], [0, 1 - lag, lag]))
    return bool(np.all(np.abs(np.roots(characteristic)) < 1))


def margins(kp, ki, shift, k):
    """Phase margin in degrees and gain margin in dB of one limit loop at MARGIN_WINDOW."""
    if not stable(kp, ki, shift, k):
        return -180.0, -np.inf
    proportional, integral, alpha, lag = loop_terms(kp, ki, shift, k)
    delay = 1 / np.exp(1j * FREQUENCIES)
    loop = ((proportional + integral / (1 - delay)) * plant_gain() * ((1 - lag) * delay + lag * delay**2)
            * alpha / (1 - (1 - alpha) * delay))
    magnitude = np.abs(loop)
    phase = np.unwrap(np.angle(loop))
    gain_cross = np.nonzero(np.diff(np.sign(magnitude - 1)))[0]
    phase_cross = np.nonzero(np.diff(np.sign(phase + np.pi)))[0]
    phase_margin = min((180 + np.degrees(phase[i]) for i in gain_cross), default=180.0)
    gain_margin = min((-20 * np.log10(magnitude[i]) for i in phase_cross), default=np.inf)
    return phase_margin, gain_margin


def headroom(overshoot, band, release, loops):
    if release is None:
        return -1.0
    figures = [1 - overshoot / OVERSHOOT_LIMIT, 1 - band / BAND_LIMIT, 1 - release / HORIZON]
    for phase_margin, gain_margin in loops:
        figures += [phase_margin / PM_LIMIT - 1, gain_margin / GM_LIMIT - 1]
    return min(figures)


def search(k2):
    """Best gains for one K2, or None, with the lowest overshoot seen with both loops in margin."""
    best = None
    lowest = None
    for shift in SHIFTS:
        for kp in KP_GRID:
            for ki in KI_GRID:
                loops = (margins(kp, ki, shift, K1), margins(kp, ki, shift, k2))
                if any(pm < PM_LIMIT or gm < GM_LIMIT for pm, gm in loops):
                    continue
                overshoot, band, release = step_figures(kp, ki, shift)
                lowest = overshoot if lowest is None else min(lowest, overshoot)
                score = headroom(overshoot, band, release, loops)
                if score >= 0 and (best is None or score > best[0]):
                    best = (score, kp, ki, shift, overshoot, band, release, loops)
    return best, lowest


def main():
    parser = argparse.ArgumentParser()
    default_out = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")
    parser.add_argument("--out", default=default_out, help="folder for pi_gains.txt")
    args = parser.parse_args()

    # Smallest K2 that leaves one gain set for both loops
    print(f"Workload: {DOMAINS} domains, WINDOW {WINDOW}, PL1 {PL1}, full load "
          f"{FULL_ENERGY / PL1:.3f} x PL1, low load {window_energy(RATIO_ONE * WINDOW, LOW_RATE) / PL1:.3f} x PL1")
    rejected = []
    for k2 in K2_CHOICES:
        best, lowest = search(k2)
        if best is not None:
            break
        seen = "no set in margin" if lowest is None else f"lowest overshoot {100 * lowest:.2f}%"
        print(f"K2 {k2}: no gains meet the targets with both loops in margin ({seen})")
        rejected.append(k2)
    else:
        print("no K2 leaves gains that meet the targets")
        return 1
    _, kp, ki, shift, overshoot, band, release, loops = best
    tau = k2 << 8 | K1

    os.makedirs(args.out, exist_ok=True)
    path = os.path.join(args.out, "pi_gains.txt")
    with open(path, "w") as handle:
        handle.write("# Generated by dv/dpc/model/design_gains.py, do not edit.\n")
        if rejected:
            handle.write(f"# K2 is {k2} because no gains meet the PL1 targets with the PL2 loop in margin "
                         f"at K2 {' or '.join(str(k) for k in rejected)}.\n")
        handle.write(f"# TAU 0x{tau:03X} sets K1 {K1} and K2 {k2}.\n")
        handle.write(f"KP {kp}\nKI {ki}\nPI_SHIFT {shift}\nTAU {tau}\n")

    print(f"Gains: KP {kp}, KI {ki}, PI_SHIFT {shift} (PI_GAIN 0x{(ki & 0xFFFF) << 16 | kp & 0xFFFF:08X}), "
          f"TAU 0x{tau:03X}")
    print(f"{'Loop':6}{'K':>4}{'Phase margin':>16}{'Gain margin':>15}")
    for name, k, (phase_margin, gain_margin) in (("PL1", K1, loops[0]), ("PL2", k2, loops[1])):
        print(f"{name:6}{k:>4}{phase_margin:>12.1f} deg{gain_margin:>12.1f} dB")
    print(f"Margins at WINDOW {MARGIN_WINDOW}, where the cap reaches the edges {CAP_LAG} cycles late")
    print(f"Step to 150%: overshoot {100 * overshoot:.2f}%, worst error from {HORIZON} windows on {100 * band:.3f}%")
    print(f"Fall to 50%: cap back at 65536 after {release} windows (limit {HORIZON})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
