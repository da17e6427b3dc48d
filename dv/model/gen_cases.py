#!/usr/bin/env python3
"""Write the recorded sense sequences of dv/tests/cases from a closed-loop run of a small plant."""

import argparse
import os
import sys

import numpy as np

sys.dont_write_bytecode = True

from case_file import Case, read_coefficients, write_case
from nvr_model import CompConfig, CompensatorRail, sat, slew_step

CLOCK = 600e6
PERIOD = 600
SAMPLES_PER_PERIOD = 12
SAMPLE_CYCLES = PERIOD // SAMPLES_PER_PERIOD
SUBSTEP = 5
DUTY_DELAY = 20
CODE_VOLTS = 0.5e-3

PHASES = 12
L_TOTAL = 150e-9 / PHASES
R_TOTAL = 1.3e-3 / PHASES
C_OUT = 3e-3
ESR = 0.2e-3


def base_regs(coefs, vtarget=1600, dmax=0x4000, dmin=0):
    return {
        "PERIOD": PERIOD,
        "VTARGET": vtarget,
        "SLEW": 0,
        "DROOP": 0,
        "DUTY_LIMIT": (dmax << 16) | dmin,
        "BOOST": 0,
        "OV": 0xFFF,
        "UV": 0,
        "BANK": 0,
    }


def run(case, count, load_at, vin_at=lambda n: 12.0):
    """Close the loop around the bit-exact compensator and record the ADC codes."""
    regs = dict(case.regs)
    bank = regs["BANK"]
    comp = CompensatorRail()
    vout0 = regs["VTARGET"] * CODE_VOLTS
    current = load_at(0)
    inductor = current
    capacitor = vout0
    duty = vout0 / 12.0
    queue = []
    target = regs["VTARGET"] << 16
    actions = {}
    for sample, text in case.actions:
        actions.setdefault(sample, []).append(text)
    pending = {}
    next_bank = bank
    dt = SUBSTEP / CLOCK

    for number in range(count):
        for text in actions.get(number, []):
            fields = text.split()
            if fields[0] == "reg":
                pending[fields[1]] = int(fields[2], 0)
            elif fields[0] == "commit":
                regs.update(pending)
                pending = {}
        cfg = CompConfig.from_regs(regs)

        # Slewed target at the sample
        for _ in range(SAMPLE_CYCLES):
            target = slew_step(target, regs["VTARGET"], regs["SLEW"])

        load = load_at(number)
        vin = vin_at(number)
        vout = capacitor + ESR * (inductor - load)
        code = int(np.clip(round(vout / CODE_VOLTS), 0, 4095))
        case.raw.append(code)
        case.target.append(target >> 16)
        case.load.append(load)

        coefs = case.coefs[next_bank]
        next_bank = regs["BANK"]
        result = comp.step(sat((target >> 16) - code, 16), coefs, cfg)
        queue.append((DUTY_DELAY // SUBSTEP, result.duty / 65536.0))

        for _ in range(SAMPLE_CYCLES // SUBSTEP):
            if queue and queue[0][0] <= 0:
                duty = queue.pop(0)[1]
            queue = [(delay - 1, value) for delay, value in queue]
            vout = capacitor + ESR * (inductor - load)
            inductor += (duty * vin - inductor * R_TOTAL - vout) / L_TOTAL * dt
            inductor = max(inductor, 0.0) if duty == 0 else inductor
            capacitor += (inductor - load) / C_OUT * dt
    return case


def scaled(coefs, factor):
    return [int(round(c * factor)) for c in coefs[:4]] + list(coefs[4:])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=os.path.join(os.path.dirname(__file__), "..", "tests", "cases"))
    args = parser.parse_args()

    table = read_coefficients(os.path.join(args.out, "coef_default.txt"))
    coefs = [table[name] for name in ("b0", "b1", "b2", "b3", "a1", "a2", "a3")]
    plant = (f"Plant of {PHASES} phases, {L_TOTAL * 1e9:.1f} nH and {R_TOTAL * 1e3:.3f} mOhm in total, "
             f"C {C_OUT * 1e3:g} mF, ESR {ESR * 1e3:g} mOhm, averaged, one sample every {SAMPLE_CYCLES} cycles.")
    cases = []

    case = Case("load_step", ["Load step from 20 A to 150 A at sample 700.", plant],
                base_regs(coefs), {0: coefs})
    cases.append(run(case, 1400, lambda n: 20.0 if n < 700 else 150.0))

    case = Case("load_release_full_scale",
                ["Release of 400 A at sample 700 on a 1.95 V rail. The ADC sits at 4095 during the overshoot.",
                 "Boost is on with a threshold of 40 codes and a shift of 6.", plant],
                base_regs(coefs, vtarget=3900), {0: coefs})
    case.regs["BOOST"] = (1 << 24) | (6 << 16) | 40
    cases.append(run(case, 1400, lambda n: 400.0 if n < 700 else 0.0))

    case = Case("clamp_windup",
                ["DMAX is 0x1200. The input dips from 12 V to 9.5 V between samples 300 and 900, so the",
                 "duty sits at DMAX while the integrator would wind up, and leaves it when the input returns.", plant],
                base_regs(coefs, dmax=0x1200), {0: coefs})
    cases.append(run(case, 1400, lambda n: 100.0, lambda n: 9.5 if 300 <= n < 900 else 12.0))

    case = Case("slew",
                ["Target slews from 1600 to 1400 codes from sample 600 and back from sample 1000,",
                 "at 2185 (0.16 codes per cycle).", plant],
                base_regs(coefs), {0: coefs})
    case.regs["SLEW"] = 2185
    case.actions = [(600, "reg VTARGET 1400"), (600, "commit"), (1000, "reg VTARGET 1600"), (1000, "commit")]
    cases.append(run(case, 1400, lambda n: 60.0))

    case = Case("bank_swap",
                ["Bank 1 has the numerator of bank 0 scaled by 0.75. Swap to bank 1 at sample 600,",
                 "load step from 30 A to 130 A at sample 800, swap back to bank 0 at sample 1100.", plant],
                base_regs(coefs), {0: coefs, 1: scaled(coefs, 0.75)})
    case.actions = [(600, "reg BANK 1"), (600, "commit"), (1100, "reg BANK 0"), (1100, "commit")]
    cases.append(run(case, 1400, lambda n: 30.0 if n < 800 else 130.0))

    for case in cases:
        write_case(os.path.join(args.out, f"{case.name}.txt"), case)
        raw = np.array(case.raw)
        print(f"{case.name}: {len(raw)} samples, codes {raw.min()}..{raw.max()}")


if __name__ == "__main__":
    main()
