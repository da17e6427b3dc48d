#!/usr/bin/env python3
"""Compensator coefficient sets for the normalized loop, with their margins on the testbench plant."""

import argparse
import math
import os
import sys

import numpy as np
from scipy import linalg, signal

# Testbench plant, per phase, with a constant-current electronic load
VIN = 12.0
VOUT = 0.8
L_PHASE = 150e-9
R_PHASE = 0.3e-3 + 1.0e-3
C_OUT = 3e-3
ESR = 0.2e-3
PHASE_RATING = 40.0
CODE_VOLTS = 0.5e-3
TARGET_CODE = 1600

# Switching frequencies
FREQUENCIES = {"400k": 1500, "1m": 600, "2m": 300}
FREQUENCY_NAMES = {"400k": "400 kHz", "1m": "1 MHz", "2m": "2 MHz"}
DESIGN_PHASES = 12

# Timing in cycles of the 600 MHz clock. A sample event at master count m starts the ADC in
# cycle m + 1, which samples the plant at the edge ending that cycle. The duty trace comes
# SENSE_TO_DUTY cycles after the strobe and reaches the compare register two cycles later.
CLOCK = 600e6
ADC_LATENCY = 20
SENSE_TO_DUTY = 19
SAMPLE_AT = 2
WIDTH_AT = 1 + ADC_LATENCY + 1 + SENSE_TO_DUTY + 2
DEAD = 8
MIN_ON = 16
MIN_OFF = 16
SKIP = 4

# Number formats
COEF_FRAC = 20
COEF_W = 24
# One code of error is 1 << 16 in the MAC operand, e' having 8 fraction bits and entering as e' << 8
ERR_SHIFT = 16
Y_FRAC = 30
B_SCALE = 2.0 ** (Y_FRAC + COEF_FRAC - ERR_SHIFT)
A_SCALE = 2.0**COEF_FRAC
DUTY_MIN = 0
DUTY_MAX = 0x4000

# Required margins, and the time to settle within 1% after a 25% to 100% load step and after a
# slew at the soft-start rate of the tests
PM_LIMIT = 45.0
GM_LIMIT = 6.0
SETTLE_LIMIT = 300e-6
SLEW_FROM = 800
SLEW_RATE = 1748

POLE_ESR = 1.0 / (2 * np.pi * ESR * C_OUT)

# Recorded-sequence set, kept at its first design point (twelve phases at 12 MS/s, gain
# matched on a 16 mOhm load) because the recorded sequences and unit vectors were made with it
DEFAULT_SHAPE = (65e3, 18e3, POLE_ESR, 1.2e6)
DEFAULT_FS = 12e6
DEFAULT_LOAD_RESISTANCE = VOUT / 50.0

# One set per sample count S and switching frequency, because a set belongs to its sample rate
# (S samples per period). The counts are those that the tests map onto a regulating rail. Each
# shape is the crossover on the twelve-phase plant, the double zero, the ESR pole and a high pole
# (Hz). The zeros sit between the one-phase (7.5 kHz) and twelve-phase (26 kHz) resonances. Lower
# zeros give more phase but too little integral gain, and an error left by a slew then takes
# hundreds of microseconds to decay.
#
# The crossover is lower at 400 kHz because one phase alone takes a new width only once per
# period, which costs margin in the sampled loop long before the averaged loop shows it. At
# S = 1 and 400 kHz the zeros go down to 6 kHz, because with a 40 kHz crossover zeros at 8 kHz
# and above leave less than 45 degrees.
#
# Three sets leave that pattern for large-signal reasons that the margins do not show. S = 6 at
# 1 MHz crosses at 100 kHz with zeros at 22 kHz, because a soft start with the phases off between
# pulses ends on the duty of discontinuous conduction, and a slower loop lets a 0.9 V rail at
# light load reach OV before the integrator has pulled that duty back. S = 4 at 1 MHz is slower
# (50 kHz, zeros at 12 kHz, high pole 400 kHz), because with the error scaled by 12 at one phase
# an 80 kHz set drives a single sample 60 codes low into both clamps. S = 12 at 400 kHz crosses
# at 70 kHz with zeros at 11 kHz to cut the soft-start lag at twelve phases. It also has to
# survive P = 300, because a test that changes P keeps its first set, and there it grows no
# faster than a 55 kHz set with zeros at 10 kHz.
SHAPES = {
    (1, "400k"): (40e3, 6e3, POLE_ESR, 400e3),
    (1, "1m"): (80e3, 10e3, POLE_ESR, 800e3),
    (1, "2m"): (80e3, 14e3, POLE_ESR, 800e3),
    (2, "400k"): (50e3, 8e3, POLE_ESR, 500e3),
    (2, "1m"): (80e3, 12e3, POLE_ESR, 800e3),
    (2, "2m"): (80e3, 14e3, POLE_ESR, 800e3),
    (3, "400k"): (55e3, 10e3, POLE_ESR, 550e3),
    (3, "1m"): (80e3, 14e3, POLE_ESR, 800e3),
    (3, "2m"): (80e3, 14e3, POLE_ESR, 800e3),
    (4, "400k"): (60e3, 10e3, POLE_ESR, 600e3),
    (4, "1m"): (50e3, 12e3, POLE_ESR, 400e3),
    (4, "2m"): (80e3, 18e3, POLE_ESR, 800e3),
    (6, "400k"): (55e3, 10e3, POLE_ESR, 550e3),
    (6, "1m"): (100e3, 22e3, POLE_ESR, 800e3),
    (6, "2m"): (80e3, 14e3, POLE_ESR, 800e3),
    (12, "400k"): (70e3, 11e3, POLE_ESR, 550e3),
    (12, "1m"): (80e3, 18e3, POLE_ESR, 800e3),
    (12, "2m"): (80e3, 18e3, POLE_ESR, 800e3),
}


def normalization(phases):
    return round(4096 * 12 / max(phases, 1))


def step(period, count):
    return (period * (65536 // count)) >> 16


def plant(s, phases, load_resistance=None):
    """Output voltage in codes per unit duty with all phases equal."""
    inductance = L_PHASE / phases
    resistance = R_PHASE / phases
    zc = ESR + 1.0 / (s * C_OUT)
    if load_resistance is not None:
        zc = zc * load_resistance / (zc + load_resistance)
    return VIN * zc / (s * inductance + resistance + zc) / CODE_VOLTS


def quantize(shape, fs, load_resistance=None):
    """Type-III prototype scaled for the crossover, bilinear at fs, Q3.20."""
    crossover, zero, pole_low, pole_high = shape
    wz = 2 * np.pi * zero
    num = np.polymul([1 / wz, 1], [1 / wz, 1])
    den = np.polymul([1, 0], np.polymul([1 / (2 * np.pi * pole_low), 1], [1 / (2 * np.pi * pole_high), 1]))
    s = 2j * np.pi * crossover
    gain = 1.0 / abs(np.polyval(num, s) / np.polyval(den, s) * plant(s, DESIGN_PHASES, load_resistance))

    b_real, a_real = signal.bilinear(gain * num, den, fs)
    b_int = np.round(b_real / a_real[0] * B_SCALE).astype(np.int64)
    a_int = np.round(-a_real[1:] / a_real[0] * A_SCALE).astype(np.int64)

    # Keep the integrator pole exactly at z = 1
    a_int[2] = (1 << COEF_FRAC) - a_int[0] - a_int[1]
    if np.any(np.abs(np.concatenate((b_int, a_int))) >= 1 << (COEF_W - 1)):
        raise ValueError("coefficient out of Q3.20 range")
    return b_int, a_int


class Schedule:
    """Sample, width and edge times of one master period, in cycles."""

    def __init__(self, period, samples, phases, extra_delay=0):
        self.period = period
        self.samples = samples
        self.phases = phases
        half = period >> 1
        width = round(VOUT / VIN * period)
        self.sample_times = [k * step(period, samples) + SAMPLE_AT for k in range(samples)]
        self.width_times = [k * step(period, samples) + WIDTH_AT + extra_delay for k in range(samples)]

        # Rise fixed when the low side is released, fall decided one cycle ahead
        self.rise_decisions = []
        self.fall_decisions = []
        for slot in range(phases):
            offset = slot * step(period, phases)
            self.rise_decisions.append(offset + half - math.ceil(width / 2) - DEAD - 1)
            self.fall_decisions.append(offset + half + width // 2 - 1)

    def feeding_sample(self, decision):
        """Sampling time of the sample whose width is in the compare register at a decision."""
        best = None
        for k in range(self.samples):
            for turn in range(-3, 1):
                ready = self.width_times[k] + turn * self.period
                if ready <= decision and (best is None or ready > best[0]):
                    best = (ready, self.sample_times[k] + turn * self.period)
        return best[1]

    def ages(self):
        """Sample-to-edge ages of every edge, in cycles."""
        result = []
        for decision in self.rise_decisions:
            result.append(decision + DEAD + 1 - self.feeding_sample(decision))
        for decision in self.fall_decisions:
            result.append(decision + 1 - self.feeding_sample(decision))
        return np.array(result, dtype=float)


def controller(b_int, a_int, z):
    zinv = 1.0 / z
    b = b_int / B_SCALE
    a = np.concatenate(([1.0], -a_int / A_SCALE))
    return np.polyval(b[::-1], zinv) / np.polyval(a[::-1], zinv)


def loop_response(b_int, a_int, freqs, period, samples, phases, gain):
    """Averaged loop: normalization, controller, sample-to-edge ages and plant."""
    s = 2j * np.pi * freqs
    fs = CLOCK * samples / period
    ages = Schedule(period, samples, phases).ages()
    modulator = np.mean(np.exp(-np.outer(s, ages) / CLOCK), axis=1)
    return gain / 4096.0 * controller(b_int, a_int, np.exp(s / fs)) * modulator * plant(s, phases)


def frequency_margins(b_int, a_int, period, samples, phases, gain):
    fs = CLOCK * samples / period
    freqs = np.logspace(1, np.log10(fs / 2 * 0.999), 6000)
    loop = loop_response(b_int, a_int, freqs, period, samples, phases, gain)
    mag = np.abs(loop)

    # Phase margin at every gain crossing, crossover at the last one
    cross = np.where((mag[:-1] - 1) * (mag[1:] - 1) < 0)[0]
    if len(cross) == 0:
        return 0.0, -np.inf, -np.inf
    pm = np.min(180.0 - np.abs(np.degrees(np.angle(loop[cross]))))
    crossover = freqs[cross[-1]]

    # Gain margin at every -180 crossing, up or down
    flips = np.where((np.imag(loop[:-1]) * np.imag(loop[1:]) < 0) & (np.real(loop[:-1]) < 0))[0]
    gm = np.inf
    for index in flips:
        gm = min(gm, abs(20 * np.log10(mag[index])))
    return crossover, pm, gm


# In run an output beyond DMIN or DMAX in the direction of its error is frozen, and the history
# takes that sample as a zero input. Only the kicked output has an error, so the rest of the
# response is never frozen or cut and only the duty clips. A larger kick is dropped from the
# history instead of being answered.
def kick_range(b_int):
    """Largest one-sample error in codes at N = 1, of either sign, whose output stays inside
    DMIN to DMAX at the operating point, so that it is not frozen."""
    per_code = b_int[0] / B_SCALE * 65536 * normalization(1) / 4096.0
    duty = VOUT / VIN * 65536
    return min(DUTY_MAX - duty, duty - DUTY_MIN) / per_code


PLANT_STEPS = {}


def plant_step(phases, cycles):
    """Free response of total current and capacitor voltage over a number of cycles."""
    key = (phases, cycles, L_PHASE)
    if key not in PLANT_STEPS:
        matrix = np.array([[-(R_PHASE + phases * ESR) / L_PHASE, -phases / L_PHASE], [1.0 / C_OUT, 0.0]])
        PLANT_STEPS[key] = linalg.expm(matrix * cycles / CLOCK)
    return PLANT_STEPS[key]


class Lifted:
    """Exact small-signal model of one master period, edge by edge."""

    def __init__(self, b_int, a_int, period, samples, phases, gain, extra_delay=0):
        self.schedule = Schedule(period, samples, phases, extra_delay)
        self.period = period
        self.samples = samples
        self.beta = b_int / B_SCALE
        self.alpha = a_int / A_SCALE
        self.normal = gain / 4096.0
        self.kick = VIN * period / 2 / CLOCK / L_PHASE

        # Plant, filter history, samples in flight by period turn, width, rise latch
        self.turns = max(self.schedule.width_times) // period + 1
        self.slots = 8
        self.duty = self.slots + samples * self.turns
        self.latch = self.duty + 1
        self.size = self.latch + 1
        self.phases = phases

        # Events as (time, order, kind, index, turn)
        events = []
        for k, time in enumerate(self.schedule.sample_times):
            events.append((time % period, 0, "sample", k, 0))
        for k, time in enumerate(self.schedule.width_times):
            events.append((time % period, 2, "width", k, time // period))
        for slot, time in enumerate(self.schedule.fall_decisions):
            events.append(((time + 1) % period, 1, "fall", slot, 0))
        for slot, time in enumerate(self.schedule.rise_decisions):
            events.append((time % period, 3, "release", slot, 0))
            events.append(((time + DEAD + 1) % period, 4, "rise", slot, 0))
        self.events = sorted(events)

        # Samples in flight move one turn at the period end
        self.turn_shift = np.eye(self.size)
        for turn in range(self.turns - 1, 0, -1):
            for k in range(samples):
                row = self.slots + turn * samples + k
                self.turn_shift[row, :] = np.eye(self.size)[row - samples]

    def propagate(self, cycles):
        matrix = np.eye(self.size)
        matrix[:2, :2] = plant_step(self.phases, cycles)
        return matrix

    def event_matrix(self, kind, index, turn, scale):
        unit = np.eye(self.size)
        matrix = np.eye(self.size)
        if kind == "sample":
            error = -self.normal * np.array([ESR, 1.0]) / CODE_VOLTS
            output = np.zeros(self.size)
            output[:2] = self.beta[0] * error
            output[2:5] = self.beta[1:]
            output[5:8] = self.alpha
            matrix[2, :] = 0.0
            matrix[2, :2] = error
            matrix[3, :] = unit[2]
            matrix[4, :] = unit[3]
            matrix[5, :] = output
            matrix[6, :] = unit[5]
            matrix[7, :] = unit[6]
            matrix[self.slots + index, :] = output
        elif kind == "width":
            matrix[self.duty, :] = unit[self.slots + turn * self.samples + index]
        elif kind == "release":
            matrix[self.latch, :] = unit[self.duty]
        elif kind == "rise":
            matrix[0, self.latch] += scale * self.kick
        elif kind == "fall":
            matrix[0, self.duty] += scale * self.kick
        return matrix

    def spectral_radius(self, scale=1.0):
        total = np.eye(self.size)
        now = 0
        for time, _, kind, index, turn in self.events:
            total = self.event_matrix(kind, index, turn, scale) @ self.propagate(time - now) @ total
            now = time
        total = self.turn_shift @ self.propagate(self.period - now) @ total
        return np.max(np.abs(np.linalg.eigvals(total)))


def exact_gain_margin(lifted):
    """Smallest loop-gain change in dB, up or down, that makes the sampled loop unstable."""
    if lifted.spectral_radius() >= 1.0:
        return -np.inf
    worst = np.inf
    for sign in (1.0, -1.0):
        low = 0.0
        for db in np.arange(1.0, 41.0, 1.0):
            if lifted.spectral_radius(10 ** (sign * db / 20)) >= 1.0:
                high = db
                for _ in range(12):
                    middle = (low + high) / 2
                    if lifted.spectral_radius(10 ** (sign * middle / 20)) >= 1.0:
                        high = middle
                    else:
                        low = middle
                worst = min(worst, high)
                break
            low = db
    return worst


def delay_margin(b_int, a_int, period, samples, phases, gain, crossover):
    """Extra cycles of sense-to-duty delay the sampled loop takes before it goes unstable.

    The search stops at 90 degrees of the crossover or eight periods, whichever comes first,
    and then returns that many cycles with found False.
    """
    limit = min(int(CLOCK / crossover / 4), 8 * period)
    low = 0
    high = None
    stride = max(1, limit // 40)
    for extra in range(stride, limit + 1, stride):
        if Lifted(b_int, a_int, period, samples, phases, gain, extra).spectral_radius() >= 1.0:
            high = extra
            break
        low = extra
    if high is None:
        return low, False
    while high - low > 1:
        middle = (low + high) // 2
        if Lifted(b_int, a_int, period, samples, phases, gain, middle).spectral_radius() >= 1.0:
            high = middle
        else:
            low = middle
    return low, True


def sat(value, bits):
    limit = 1 << (bits - 1)
    return min(max(value, -limit), limit - 1)


def round20(value):
    return sat((value + (1 << 19)) >> 20, 32)


class Compensator:
    """Compensator arithmetic of the interface specification in run, with the error normalization.
    The driving count does not change, so the history is never rescaled."""

    def __init__(self, b_int, a_int, duty):
        self.b = [int(v) for v in b_int]
        self.a = [int(v) for v in a_int]
        self.errors = [0, 0, 0]
        self.outputs = [duty << 14] * 3

    def step(self, error, phases):
        scaled = sat((error * normalization(phases) + 8) >> 4, 24)
        partial = 0
        for coef, operand in (
            (self.b[1], self.errors[0] << 8),
            (self.b[2], self.errors[1] << 8),
            (self.b[3], self.errors[2] << 8),
            (self.a[1], self.outputs[1]),
            (self.a[2], self.outputs[2]),
            (self.a[0], self.outputs[0]),
        ):
            partial = sat(partial + round20(coef * operand), 32)
        output = sat(partial + round20(self.b[0] * (scaled << 8)), 32)
        low = DUTY_MIN << 14
        high = DUTY_MAX << 14
        if (output < low and scaled < 0) or (output > high and scaled > 0):
            self.errors = [0] + self.errors[:2]
            self.outputs = [partial] + self.outputs[:2]
        else:
            self.errors = [scaled] + self.errors[:2]
            self.outputs = [output] + self.outputs[:2]
        return min(max(output, low), high) >> 14


def closed_loop(b_int, a_int, samples, frequency, phases, load, start_code=TARGET_CODE, slew=0):
    """Averaged plant with edge-timed pulses around the compensator arithmetic.

    After 100 us at the first load the load moves to the second and the target slews from
    start_code to TARGET_CODE at slew (codes per cycle, 16 fraction bits). Returns the largest
    deviation from the slewed target and the time from the end of the change to the last
    sample outside 1% of the target.
    """
    period = FREQUENCIES[frequency]
    schedule = Schedule(period, samples, phases)
    half = period >> 1
    before, after = load

    # Plant with the load as an input: total current, capacitor voltage, load
    matrix = np.zeros((3, 3))
    matrix[0, :] = [-(R_PHASE + phases * ESR) / L_PHASE, -phases / L_PHASE, phases * ESR / L_PHASE]
    matrix[1, :] = [1.0 / C_OUT, 0.0, -1.0 / C_OUT]
    propagators = {}

    def propagate(state, cycles, amps):
        if cycles not in propagators:
            propagators[cycles] = linalg.expm(matrix * cycles / CLOCK)
        return (propagators[cycles] @ np.array([state[0], state[1], amps]))[:2]

    duty = round((start_code * CODE_VOLTS + before * R_PHASE / phases) / VIN * 65536)
    comp = Compensator(b_int, a_int, duty)
    state = np.array([before, start_code * CODE_VOLTS])
    width = duty * period / 65536
    rise_width = [width] * phases
    in_flight = []

    events = []
    for k, time in enumerate(schedule.sample_times):
        events.append((time, 0, "sample", k))
    for slot, time in enumerate(schedule.fall_decisions):
        events.append((time + 1, 1, "fall", slot))
    for slot, time in enumerate(schedule.rise_decisions):
        events.append((time, 3, "release", slot))
        events.append((time + DEAD + 1, 4, "rise", slot))

    change = int(100e-6 * CLOCK)
    ramp = 0 if slew == 0 else ((TARGET_CODE - start_code) << 16) // slew
    end = change + ramp + int(300e-6 * CLOCK)
    now = 0
    trace = []
    for start in range(0, end, period):
        for time, _, kind, index in sorted((start + t, order, kind, index) for t, order, kind, index in events):
            amps = after if time >= change else before
            state = propagate(state, time - now, amps)
            now = time

            # Fall decided a cycle ahead of its edge
            while in_flight and in_flight[0][0] <= time - (1 if kind == "fall" else 0):
                width = in_flight.pop(0)[1]

            if kind == "sample":
                target = start_code + (max(time - change, 0) * slew >> 16)
                target = min(target, TARGET_CODE) if slew else TARGET_CODE
                vout = state[1] + ESR * (state[0] - amps)
                code = min(max(round(vout / CODE_VOLTS), 0), 4095)
                duty = comp.step(sat(target - code, 16), phases)
                in_flight.append((time - SAMPLE_AT + WIDTH_AT, ((duty * period) >> 12) / 16.0))
                trace.append((time, vout - target * CODE_VOLTS))
            elif kind == "release":
                rise_width[index] = width
            else:
                pulse = rise_width[index] if kind == "rise" else width
                if pulse < SKIP:
                    pulse = 0.0
                else:
                    pulse = min(max(pulse, MIN_ON), period - MIN_OFF, 2 * (half - DEAD - 1))
                state = state + np.array([VIN * pulse / 2 / CLOCK / L_PHASE, 0.0])

    times = np.array([time for time, _ in trace])
    errors = np.array([error for _, error in trace])
    deviation = np.abs(errors)
    moved = times >= change
    outside = np.where(moved & (deviation > 0.01 * VOUT))[0]
    settle = 0.0 if len(outside) == 0 else max(times[outside[-1]] - change - ramp, 0) / CLOCK
    if len(outside) and outside[-1] == len(times) - 1:
        settle = np.inf
    return max(np.max(errors[moved]), 0.0), max(-np.min(errors[moved]), 0.0), settle


class Result:
    def __init__(self, phases, gain):
        self.phases = phases
        self.gain = gain
        self.crossover = 0.0
        self.pm = -np.inf
        self.gm = -np.inf
        self.stable = False
        self.exact_gm = -np.inf
        self.delay_pm = -np.inf
        self.delay_found = True
        self.peak = None
        self.settle = None
        self.lag = None
        self.slew_settle = None
        self.release = None

    def worst_pm(self):
        if not self.stable:
            return -np.inf
        return self.pm if self.delay_pm is None else min(self.pm, self.delay_pm)

    def worst_gm(self):
        return min(self.gm, self.exact_gm) if self.stable else -np.inf

    def passes(self):
        settled = all(time is None or time <= SETTLE_LIMIT for time in (self.settle, self.slew_settle))
        return self.worst_pm() >= PM_LIMIT and self.worst_gm() >= GM_LIMIT and settled


def analyse(b_int, a_int, samples, frequency, normalized=True, steps=False, delay=True):
    period = FREQUENCIES[frequency]
    results = []
    for phases in range(1, samples + 1):
        gain = normalization(phases) if normalized else 4096
        result = Result(phases, gain)
        result.crossover, result.pm, result.gm = frequency_margins(b_int, a_int, period, samples, phases, gain)
        lifted = Lifted(b_int, a_int, period, samples, phases, gain)
        result.stable = lifted.spectral_radius() < 1.0
        if result.stable:
            result.exact_gm = exact_gain_margin(lifted)
            if delay:
                extra, result.delay_found = delay_margin(b_int, a_int, period, samples, phases, gain, result.crossover)
                result.delay_pm = 360.0 * result.crossover * extra / CLOCK
            else:
                result.delay_pm = None
        if steps:
            rating = PHASE_RATING * phases
            high, low, result.settle = closed_loop(b_int, a_int, samples, frequency, phases, (0.25 * rating, rating))
            result.peak = max(high, low)
            high, low, result.slew_settle = closed_loop(
                b_int, a_int, samples, frequency, phases, (0.25 * rating, 0.25 * rating), SLEW_FROM, SLEW_RATE
            )
            result.lag = max(high, low)
            result.release, _, _ = closed_loop(b_int, a_int, samples, frequency, phases, (0.75 * rating, 0.05 * rating))
        results.append(result)
    return results


def worst(results):
    return (
        min(r.worst_pm() for r in results),
        min(r.worst_gm() for r in results),
        min(r.crossover for r in results),
        max(r.crossover for r in results),
    )


def figure(value, digits=1):
    if value is None:
        return "-"
    if value == np.inf:
        return "inf"
    if value == -np.inf:
        return "unstable"
    return f"{value:.{digits}f}"


def coefficient_text(b_int, a_int, header):
    lines = [f"# {text}" for text in header]
    for name, value in zip(("b0", "b1", "b2", "b3"), b_int):
        lines.append(f"{name} {int(value)}")
    for name, value in zip(("a1", "a2", "a3"), a_int):
        lines.append(f"{name} {int(value)}")
    lines.append(f"dmin {DUTY_MIN}")
    lines.append(f"dmax {DUTY_MAX}")
    return "\n".join(lines) + "\n"


def plant_line():
    return (
        f"Plant {VIN:g} V to {VOUT:g} V, {L_PHASE * 1e9:g} nH and {R_PHASE * 1e3:g} mOhm per phase, "
        f"C {C_OUT * 1e3:g} mF with ESR {ESR * 1e3:g} mOhm, constant-current load."
    )


def margin_line(label, results):
    pm, gm, low, high = worst(results)
    return (
        f"{label}: crossover {low / 1e3:.0f} to {high / 1e3:.0f} kHz, phase margin at least {figure(pm)} deg, "
        f"gain margin at least {figure(gm)} dB."
    )


def default_set():
    return quantize(DEFAULT_SHAPE, DEFAULT_FS, DEFAULT_LOAD_RESISTANCE)


def default_file():
    b_int, a_int = default_set()
    results = analyse(b_int, a_int, 12, "1m")
    header = [
        "Generated by dv/model/design_coefficients.py, do not edit.",
        "Recorded-sequence set: twelve phases at 12 MS/s, crossover 65 kHz on a 16 mOhm load.",
        plant_line(),
        margin_line("Large build at 1 MHz, N = 1 to 12, error normalized", results),
    ]
    return coefficient_text(b_int, a_int, header)


def set_name(samples, frequency):
    return f"coef_s{samples}_{frequency}"


def set_file(samples, frequency, b_int, a_int, results):
    crossover, zero, pole_low, pole_high = SHAPES[(samples, frequency)]
    period = FREQUENCIES[frequency]
    header = [
        "Generated by dv/model/design_coefficients.py, do not edit.",
        f"S {samples} at {FREQUENCY_NAMES[frequency]}: P {period}, {CLOCK * samples / period / 1e6:g} MS/s, "
        f"error normalized by round(4096 * 12 / N).",
        f"Type III for the twelve-phase plant: crossover {crossover / 1e3:g} kHz, double zero "
        f"{zero / 1e3:g} kHz, poles {pole_low / 1e3:.0f} and {pole_high / 1e3:.0f} kHz.",
        plant_line(),
        margin_line(f"N = 1 to {samples}", results),
    ]
    return coefficient_text(b_int, a_int, header)


def print_margins(title, samples, frequency, results):
    print(title)
    print(
        f"{'S':>2} {'fsw':5} {'N':>2} {'G(N)':>6} {'fc kHz':>7} {'PM deg':>7} {'delay PM':>8} "
        f"{'GM dB':>6} {'exact GM':>8} {'step mV':>7} {'settle us':>9} {'slew mV':>7} {'settle us':>9} "
        f"{'release mV':>10}"
    )
    for r in results:
        settle = None if r.settle is None else r.settle * 1e6
        peak = None if r.peak is None else r.peak * 1e3
        slew_settle = None if r.slew_settle is None else r.slew_settle * 1e6
        lag = None if r.lag is None else r.lag * 1e3
        release = None if r.release is None else r.release * 1e3
        print(
            f"{samples:2d} {frequency:5} {r.phases:2d} {r.gain:6d} {r.crossover / 1e3:7.1f} {figure(r.pm):>7} "
            f"{('' if r.delay_found else '>') + figure(r.delay_pm):>8} {figure(r.gm):>6} {figure(r.exact_gm):>8} {figure(peak, 0):>7} "
            f"{figure(settle, 0):>9} {figure(lag, 0):>7} {figure(slew_settle, 0):>9} {figure(release, 0):>10}"
        )
    print()


def print_summary(title, rows):
    print(title)
    print(
        f"{'set':18} {'S':>2} {'fsw':5} {'fc kHz':>9} {'PM deg':>8} {'GM dB':>8} {'misses':>6} "
        f"{'kick codes':>10}"
    )
    for name, samples, frequency, results, kick in rows:
        pm, gm, low, high = worst(results)
        misses = sum(not r.passes() for r in results)
        print(
            f"{name:18} {samples:2d} {frequency:5} {low / 1e3:4.0f}-{high / 1e3:<4.0f} {figure(pm):>8} "
            f"{figure(gm):>8} {misses:6d} {figure(kick, 0):>10}"
        )
    print()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("output", nargs="?", help="write only the recorded-sequence set to this file")
    parser.add_argument("--out", help="folder for coef_default.txt and the sets per sample count and frequency")
    parser.add_argument("--compare", action="store_true", help="also show every set without normalization")
    args = parser.parse_args()

    if args.output:
        with open(args.output, "w") as handle:
            handle.write(default_file())
        return 0

    texts = {}
    rows = []
    plain_rows = []
    failed = False
    for samples, frequency in SHAPES:
        name = set_name(samples, frequency)
        fs = CLOCK * samples / FREQUENCIES[frequency]
        try:
            b_int, a_int = quantize(SHAPES[(samples, frequency)], fs)
        except ValueError as error:
            print(f"{name}: {error}")
            print("FAILED")
            return 1
        results = analyse(b_int, a_int, samples, frequency, steps=True)
        print_margins(f"{name}, error normalized", samples, frequency, results)
        failed |= not all(r.passes() for r in results)
        rows.append((name, samples, frequency, results, kick_range(b_int)))
        texts[name + ".txt"] = set_file(samples, frequency, b_int, a_int, results)
        if args.compare:
            plain = analyse(b_int, a_int, samples, frequency, normalized=False, delay=False)
            plain_rows.append((name + " raw", samples, frequency, plain, None))

    if args.compare:
        b_int, a_int = default_set()
        for samples, frequency in SHAPES:
            for normalized in (False, True):
                label = "coef_default" + ("" if normalized else " raw")
                results = analyse(b_int, a_int, samples, frequency, normalized=normalized, delay=False)
                plain_rows.append((label, samples, frequency, results, None))

    print_summary("Worst case per set, error normalized", rows)
    if args.compare:
        print_summary("Without normalization (raw) and the recorded-sequence set, no delay margin", plain_rows)

    pm = min(worst(row[3])[0] for row in rows)
    gm = min(worst(row[3])[1] for row in rows)
    settle = max(r.settle for row in rows for r in row[3])
    slew_settle = max(r.slew_settle for row in rows for r in row[3])
    print(
        f"Worst case: phase margin {figure(pm)} deg, gain margin {figure(gm)} dB, within 1% "
        f"{figure(settle * 1e6, 0)} us after a 25% to 100% step and {figure(slew_settle * 1e6, 0)} us after "
        f"a slew (limits {PM_LIMIT:g} deg, {GM_LIMIT:g} dB, {SETTLE_LIMIT * 1e6:g} us)"
    )

    if failed:
        print("FAILED, no file written" if args.out else "FAILED")
        return 1

    if args.out:
        texts["coef_default.txt"] = default_file()
        for name, text in texts.items():
            with open(os.path.join(args.out, name), "w") as handle:
                handle.write(text)
    print("PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
