#!/usr/bin/env python3
"""Stimulus and expected duties for the nvr_comp unit testbench, from the reference model."""

import argparse
import math
import os
import sys
from collections import Counter

HERE = os.path.dirname(os.path.abspath(__file__))
sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

from case_file import read_case, read_coefficients  # noqa: E402
from nvr_model import DUTY_SHIFT, RECORD_ERROR, CompConfig, CompensatorRail, droop_codes, ontime_of, sat  # noqa: E402

CASES = os.path.join(HERE, "..", "..", "tests", "cases")

# Event kinds understood by the testbench
CFG = 1
COMMIT = 2
COEF = 3
STATE = 4
PROT = 5
TARGET = 6
BOUNDARY = 7
CURRENT = 8
SAMPLE = 9
CHECK_ONTIME = 10
CHECK_SWAP = 11
DRIVE = 12
FEEDFORWARD = 13
VTARGET = 14

RAIL_OFF = 0
RAIL_SOFT_START = 1
RAIL_RUN = 2
RAIL_FAULT = 3
PROT_NORMAL = 0
PROT_HICCUP = 2

# Sample hold of the interface specification. Rail r owns the testbench cycles c with
# (c + SLOT_PHASE) % 2 == r, because the slot bit leaves reset one cycle before cycle 0.
SLOT_PHASE = 1
BUSY_OWN = 16
BUSY_OTHER = 15
TRACE_OWN = 15
TRACE_OTHER = 14


# Legal VIN_GAIN, a stage input of 20 V down to 4.5 V. Any other value acts as 0.
VIN_GAIN_MIN = 6711
VIN_GAIN_MAX = 29826

# MIN_ON stays at its reset value in the testbench, and only tells which duties the modulators
# would widen or skip
MIN_ON = 16


def preset_of(code, vin_gain, dmin, dmax):
    """d0 = min(max((v * VIN_GAIN) >> 12, DMIN), DMAX)"""
    if not VIN_GAIN_MIN <= vin_gain <= VIN_GAIN_MAX:
        vin_gain = 0
    return min(max((code * vin_gain) >> 12, dmin), dmax)


def own_cycle(rail, cycle):
    return (cycle + SLOT_PHASE) % 2 == rail


def free_after(rail, start):
    """First cycle in which the rail is free again after an update that starts in this cycle."""
    return start + 1 + (BUSY_OWN if own_cycle(rail, start) else BUSY_OTHER)


def trace_cycle(rail, start):
    return start + (TRACE_OWN if own_cycle(rail, start) else TRACE_OTHER)


class RailPlan:
    """Stimulus of one rail."""

    def __init__(self, rail, period, bank0, bank1):
        self.rail = rail
        self.events = []
        self.period = period
        self.cfg = {"period": period, "dmin": 0, "dmax": 0x4000, "boost_en": 0, "thr": 0,
                    "shift": 0, "droop": 0, "bank": 0}
        self.banks = [list(bank0), list(bank1)]
        self.last_cycle = 0
        self.drives = []
        self.vin_gain = 0

    def drive_count(self, cycle, count):
        """Driving phase count Nd from this cycle on."""
        self.add(cycle, DRIVE, count)
        self.drives.append((cycle, count))

    def drive_at(self, cycle):
        count = 12
        for at, value in sorted(self.drives):
            if at <= cycle:
                count = value
        return count

    def add(self, cycle, kind, *values):
        self.events.append((cycle, kind, self.rail) + tuple(values))

    def set_cfg(self, cycle, **fields):
        self.cfg.update(fields)
        c = self.cfg
        self.add(cycle, CFG, c["period"], c["dmin"], c["dmax"], c["boost_en"], c["thr"], c["shift"],
                 c["droop"], c["bank"])
        self.add(cycle, COMMIT)
        self.period = c["period"]

    def set_feedforward(self, cycle, vin_gain):
        self.vin_gain = vin_gain
        self.add(cycle, FEEDFORWARD, vin_gain)

    def set_vtarget(self, cycle, vtarget):
        """Committed target, which the testbench holds at 0 until told otherwise."""
        self.add(cycle, VTARGET, vtarget)
        self.add(cycle, COMMIT)

    def write_bank(self, cycle, bank, values):
        self.banks[bank] = list(values)
        for index, value in enumerate(values):
            self.add(cycle, COEF, bank, index, value & 0xFFFFFF)

    def set_state(self, cycle, state, prot=PROT_NORMAL):
        self.add(cycle, STATE, state)
        self.add(cycle, PROT, prot)

    def current(self, cycle, value, valley=0):
        """Rail current with its valley flag V."""
        self.add(cycle, CURRENT, value & 0xFFFFF, valley)

    def boundary_current(self, cycle, value, valley):
        """A boundary and its rail current 2 cycles later."""
        self.add(cycle - 2, BOUNDARY)
        self.current(cycle, value, valley)

    def sample(self, cycle, value, target):
        self.add(cycle, TARGET, target)
        self.add(cycle, SAMPLE, value)


def expected_outputs(plan):
    """Replay the rail's events through the model to get duties, trace cycles and raw errors. A
    replaced or abandoned sample never reaches the model, so it sets no gain for the next output.
    Also counts the cases of the history rule that the outputs reach."""
    comp = CompensatorRail()
    cfg = {"period": 600, "dmin": 0, "dmax": 0x4000, "boost_en": 0, "thr": 0, "shift": 0,
           "droop": 0, "bank": 0, "vtarget": 0}
    banks = [[0] * 7, [0] * 7]
    state = RAIL_OFF
    prot = PROT_NORMAL
    droop = 0
    droop_old = 0
    droop_cycle = -100
    valley = 0
    valley_old = 0
    target = 0
    next_bank = 0
    free_at = -100
    queue = []
    outputs = []
    errors = []
    seen = Counter()
    since_start = 0
    last_limits = None
    overrun = 0
    swaps = []
    last_duty = 0
    events = sorted(plan.events, key=lambda e: (e[0], e[1]))
    checks = []
    vin_gain = 0
    vin_gain_cycle = -100
    setting_cycle = -100
    fresh = True
    first = None
    history = {"held": False, "recorded": False, "restarted": False, "ended": False, "dipped": False,
               "crossed": False, "turned": False}

    def compute(sample):
        nonlocal since_start, last_limits
        cfg = sample["cfg"]
        if sample["preset"] is not None:
            history["restarted"] = history["recorded"]
            comp.preset(sample["preset"])
            since_start = 0
            last_limits = None
            history["held"] = False
            history["recorded"] = False
            for flag in ("ended", "dipped", "crossed", "turned"):
                history[flag] = False
        before = (comp.average, comp.learned, comp.pinning)
        result = comp.step(sample["error"], banks[sample["bank"]], cfg, sample["count"], sample["soft_start"],
                           sample["setpoint"], sample["vin_gain"], sample["valley"])
        count_cases(seen, result, sample, since_start, last_limits, before, comp, history)
        since_start += 1
        last_limits = (cfg.dmin, cfg.dmax, sample["vtarget"])
        outputs.append((sample["cycle"], result.duty, result.ontime, trace_cycle(plan.rail, sample["start"])))
        return result.duty

    def accepting():
        return state in (RAIL_SOFT_START, RAIL_RUN) and prot == PROT_NORMAL

    for event in events:
        cycle, kind, _ = event[:3]
        values = event[3:]

        # Samples are computed in order once they can no longer be replaced
        while queue and cycle - queue[0]["cycle"] > 40:
            sample = queue.pop(0)
            if not sample["replaced"]:
                last_duty = compute(sample)
        if kind == CFG:
            period, dmin, dmax, boost_en, thr, shift, droop_reg, bank = values
            if bank != cfg["bank"]:
                swaps.append(cycle)
            if period != cfg["period"]:
                # The new P multiplies the duty traced last before the commit
                while queue and (queue[0]["replaced"] or trace_cycle(plan.rail, queue[0]["start"]) <= cycle):
                    sample = queue.pop(0)
                    if not sample["replaced"]:
                        last_duty = compute(sample)
                if any(trace_cycle(plan.rail, s["start"]) <= cycle + 4 for s in queue if not s["replaced"]) or \
                        (outputs and outputs[-1][3] > cycle - 3):
                    raise SystemExit(f"rail {plan.rail} duty trace next to the period commit at {cycle}")
                checks.append((cycle + 3, CHECK_ONTIME, plan.rail, ontime_of(last_duty, period)))
            cfg = dict(cfg, period=period, dmin=dmin, dmax=dmax, boost_en=boost_en, thr=thr, shift=shift,
                       droop=droop_reg, bank=bank)
        elif kind == VTARGET:
            cfg = dict(cfg, vtarget=values[0])
            setting_cycle = cycle
        elif kind == COEF:
            bank, index, value = values
            banks[bank][index] = value - (1 << 24) if value >> 23 else value
        elif kind in (STATE, PROT):
            was_accepting = accepting()

            # Duties traced before the change come from the history it may clear
            while queue and (queue[0]["replaced"] or trace_cycle(plan.rail, queue[0]["start"]) < cycle):
                sample = queue.pop(0)
                if not sample["replaced"]:
                    last_duty = compute(sample)
            if kind == STATE:
                if values[0] == RAIL_SOFT_START and state in (RAIL_OFF, RAIL_FAULT):
                    comp.clear()
                    seen["V cleared by a soft start"] += valley
                    droop = droop_old = 0
                    valley = valley_old = 0
                    droop_cycle = -100
                    next_bank = cfg["bank"]
                if values[0] in (RAIL_OFF, RAIL_FAULT):
                    comp.clear()
                state = values[0]
            else:
                prot = values[0]
            if was_accepting and not accepting():
                # An update whose trace is still two or more cycles away is abandoned
                for s in queue:
                    trace = trace_cycle(plan.rail, s["start"])
                    if s["replaced"] or trace < cycle:
                        continue
                    if trace <= cycle + 1:
                        raise SystemExit(f"rail {plan.rail} duty trace next to the state change at {cycle}")
                    s["replaced"] = True
                free_at = -100
            if not accepting():
                comp.clear()
                fresh = True
        elif kind == FEEDFORWARD:
            vin_gain = values[0]
            vin_gain_cycle = cycle
            for sample in queue:
                if sample["held"] and not sample["replaced"] and sample["start"] > cycle:
                    sample["vin_gain_moved"] = True
        elif kind == TARGET:
            target = values[0]
        elif kind == CURRENT:
            value = values[0] - (1 << 20) if values[0] >> 19 else values[0]
            droop_old = droop
            droop = droop_codes(cfg["droop"], value)
            valley_old = valley
            valley = values[1]
            droop_cycle = cycle
        elif kind == SAMPLE:
            if not accepting():
                continue
            if 0 < cycle - droop_cycle < 4:
                raise SystemExit(f"rail {plan.rail} sample at {cycle} inside the droop window")
            used_droop = droop if cycle - droop_cycle >= 4 else droop_old
            used_valley = valley if cycle - droop_cycle >= 4 else valley_old
            if valley != valley_old and cycle - droop_cycle in (0, 4):
                seen[f"V of a rail current {cycle - droop_cycle} cycles before"] += 1
            error = sat(target - used_droop - values[0], 16)
            errors.append((cycle, error))
            if cycle in (vin_gain_cycle, setting_cycle):
                raise SystemExit(f"rail {plan.rail} VIN_GAIN or VTARGET written in the cycle of the sample at {cycle}")
            preset = None
            if fresh:
                preset = preset_of(values[0], vin_gain, cfg["dmin"], cfg["dmax"])
                legal = VIN_GAIN_MIN <= vin_gain <= VIN_GAIN_MAX
                first = {"value": values[0], "vtarget": cfg["vtarget"], "preset_on": legal}
                fresh = False
            held_sample = queue[-1] if queue and queue[-1]["held"] and not queue[-1]["replaced"] else None
            if held_sample and cycle < held_sample["start"]:
                # The held sample is replaced and this one takes its place
                held_sample["replaced"] = True
                overrun += 1
                start = held_sample["start"]
                next_bank = held_sample["bank"]
                held = True
            elif cycle < free_at:
                start = free_at
                held = True
            else:
                start = cycle
                held = False
            free_at = free_after(plan.rail, start)
            if preset is not None and held:
                raise SystemExit(f"rail {plan.rail} first sample of a soft start held at {cycle}")
            sample = {"cycle": cycle, "start": start, "error": error, "held": held, "replaced": False,
                      "bank": next_bank, "count": plan.drive_at(cycle), "preset": preset,
                      "soft_start": state == RAIL_SOFT_START, "setpoint": target - used_droop, "target": target,
                      "vin_gain": vin_gain, "vin_gain_moved": False, "valley": used_valley, "first": first,
                      "vtarget": cfg["vtarget"],
                      "cfg": CompConfig(cfg["dmin"], cfg["dmax"], cfg["boost_en"], cfg["thr"], cfg["shift"],
                                        cfg["period"])}
            queue.append(sample)
            next_bank = cfg["bank"]
            if any(abs(start - s) <= 4 for s in swaps):
                raise SystemExit(f"rail {plan.rail} sample start at {start} next to a bank swap")
        while len(queue) > 1:
            sample = queue.pop(0)
            if not sample["replaced"]:
                last_duty = compute(sample)
    for sample in queue:
        if not sample["replaced"]:
            compute(sample)
    return outputs, errors, overrun, checks, seen


# Cases of the history rule and the duty average that every run must reach
RULE_CASES = ("rescale", "rescale on output 1 of a soft start", "rescale on output 2 of a soft start",
              "rescale about T - D", "rescale about T - D below 0", "rescale about the average",
              "rescale about an average held by V = 0", "rescale with VIN_GAIN moved while held",
              "frozen at DMIN", "frozen at DMAX", "frozen with a rescale", "crossed limits",
              "pinned in soft start", "pinned in run while pinning", "pinned with a rescale",
              "output below hi while pinning", "pinned in run after an output below hi", "pinning ended by f = 0",
              "pinning ended by f < 0", "pinning ended in run", "run excursion frozen when not pinning",
              "run excursion frozen after pinning ended", "crossed limits while pinning",
              "pinning kept through crossed limits", "pinning started by crossed limits in soft start",
              "pinning started by crossed limits in run", "pinned in run after crossed limits started pinning",
              "pinning kept by f = 0 above hi", "pinning kept by f < 0 above hi",
              "pinned in run after f <= 0 above hi",
              "soft-start freeze at DMIN", "soft-start freeze in a ramp down with the preset on",
              "soft-start freeze in a ramp down with the preset off", "history below DMIN in soft start",
              "history above DMAX in soft start", "history below DMIN in run", "history above DMAX in run",
              "limits changed since the output before", "VTARGET changed since the output before",
              "average moved in soft start with V = 0", "average moved in soft start with V = 1",
              "average moved in run before the record", "average moved in run with V = 1", "record set",
              "average held by V = 0 after the record", "average moved with u at lo", "average moved with u at hi",
              "average moved in run at an error of 100 codes or more", "average held with u below lo",
              "average held with u above hi", "average held with u less than a duty LSB below lo",
              "average held with u less than a duty LSB above hi", "average held by crossed limits",
              "average held by boost inside the limits", "record not set in soft start with V = 1",
              "record not set beyond a limit with V = 1", "record not set by crossed limits with V = 1",
              "record not set by boost with V = 1", "record not set by an error of 17 with V = 1",
              "record not set by an error of -17 with V = 1", "record set at an error of 16",
              "record set at an error of -16",
              "average moved by a narrow duty after the record", "average moved in run after a restart",
              "V cleared by a soft start", "V of a rail current 0 cycles before", "V of a rail current 4 cycles before",
              "e' with a fraction of a code")


def count_cases(seen, result, sample, since_start, last_limits, before, comp, history):
    cfg = sample["cfg"]
    soft_start = sample["soft_start"]
    first = sample["first"]
    low = cfg.dmin << DUTY_SHIFT
    high = cfg.dmax << DUTY_SHIFT
    if result.changed:
        seen["rescale"] += 1
        if soft_start and since_start in (1, 2):
            seen[f"rescale on output {since_start} of a soft start"] += 1
        if not VIN_GAIN_MIN <= sample["vin_gain"] <= VIN_GAIN_MAX:
            seen["rescale about the average"] += 1
            seen["rescale about an average held by V = 0"] += history["held"]
        elif sample["setpoint"] < 0:
            seen["rescale about T - D below 0"] += 1
        else:
            seen["rescale about T - D"] += 1
        seen["rescale with VIN_GAIN moved while held"] += sample["vin_gain_moved"]
    average, learned, pinning = before
    if result.frozen:
        seen["frozen at DMIN" if result.output < low else "frozen at DMAX"] += 1
        seen["frozen with a rescale"] += result.changed
        excursion = not soft_start and result.output > high
        seen["run excursion frozen when not pinning"] += excursion
        seen["run excursion frozen after pinning ended"] += excursion and history["ended"]
    if pinning and not result.pinning:
        seen["pinning ended by f = 0" if result.output_error == 0 else "pinning ended by f < 0"] += 1
        seen["pinning ended in run"] += not soft_start
        history["ended"] = True
    if pinning and not result.pinned and result.pinning and cfg.dmin <= cfg.dmax:
        if result.output <= high:
            seen["output below hi while pinning"] += 1
            history["dipped"] |= not soft_start
        else:
            kept = "pinning kept by f = 0 above hi" if result.output_error == 0 else "pinning kept by f < 0 above hi"
            seen[kept] += 1
            history["turned"] = True
    if cfg.dmin > cfg.dmax:
        seen["crossed limits"] += 1
        seen["crossed limits while pinning"] += pinning
        seen["pinning kept through crossed limits"] += pinning and result.pinning
        if not pinning and result.pinning:
            seen["pinning started by crossed limits in soft start" if soft_start else
                 "pinning started by crossed limits in run"] += 1
            history["crossed"] = True
    elif result.pinned:
        seen["pinned in soft start" if soft_start else "pinned in run while pinning"] += 1
        seen["pinned with a rescale"] += result.changed
        seen["pinned in run after an output below hi"] += not soft_start and history["dipped"]
        seen["pinned in run after crossed limits started pinning"] += not soft_start and history["crossed"]
        seen["pinned in run after f <= 0 above hi"] += not soft_start and history["turned"]
    elif soft_start and result.frozen:
        seen["soft-start freeze at DMIN"] += 1
        ramp_down = first["value"] > first["vtarget"]
        seen["soft-start freeze in a ramp down with the preset on"] += ramp_down and first["preset_on"]
        seen["soft-start freeze in a ramp down with the preset off"] += ramp_down and not first["preset_on"]
    elif not result.frozen:
        where = "soft start" if soft_start else "run"
        seen[f"history below DMIN in {where}"] += result.history < low
        seen[f"history above DMAX in {where}"] += result.history > high
    for flag in ("dipped", "crossed", "turned"):
        history[flag] &= result.pinning
    if last_limits is not None:
        seen["limits changed since the output before"] += last_limits[:2] != (cfg.dmin, cfg.dmax)
        seen["VTARGET changed since the output before"] += soft_start and last_limits[2] != sample["vtarget"]
    seen["e' with a fraction of a code"] += result.normalized % 256 != 0

    # Duty average, which only a rescale without a legal VIN_GAIN shows
    moved = comp.average != average
    crossed = cfg.dmin > cfg.dmax
    inside = not crossed and low <= result.output <= high
    counting = inside and result.boost == 0
    valley = sample["valley"]
    if moved and soft_start:
        seen[f"average moved in soft start with V = {valley}"] += 1
    elif moved:
        seen["average moved in run before the record" if not learned else "average moved in run with V = 1"] += 1
        seen["average moved by a narrow duty after the record"] += learned and (result.ontime >> 4) < MIN_ON
        seen["average moved in run after a restart"] += history["restarted"] and not learned
    if moved:
        seen["average moved with u at lo"] += result.output == low
        seen["average moved with u at hi"] += result.output == high
        seen["average moved in run at an error of 100 codes or more"] += not soft_start and abs(result.error) >= 100
    elif result.duty << 10 != average:
        if crossed:
            seen["average held by crossed limits"] += 1
        elif result.output < low:
            seen["average held with u below lo"] += 1
            seen["average held with u less than a duty LSB below lo"] += low - result.output < 1 << DUTY_SHIFT
        elif result.output > high:
            seen["average held with u above hi"] += 1
            seen["average held with u less than a duty LSB above hi"] += result.output - high < 1 << DUTY_SHIFT
        else:
            seen["average held by boost inside the limits"] += result.boost != 0
        if counting and not soft_start and not valley and learned:
            seen["average held by V = 0 after the record"] += 1
            history["held"] = True
    if comp.learned and not learned:
        seen["record set"] += 1
        seen["record set at an error of 16"] += result.error == RECORD_ERROR
        seen["record set at an error of -16"] += result.error == -RECORD_ERROR
        history["recorded"] = True
    elif valley and not learned:
        seen["record not set in soft start with V = 1"] += soft_start and counting
        seen["record not set beyond a limit with V = 1"] += not soft_start and not crossed and not inside
        seen["record not set by crossed limits with V = 1"] += not soft_start and crossed
        seen["record not set by boost with V = 1"] += not soft_start and inside and result.boost != 0
        seen["record not set by an error of 17 with V = 1"] += \
            not soft_start and counting and result.error == RECORD_ERROR + 1
        seen["record not set by an error of -17 with V = 1"] += \
            not soft_start and counting and result.error == -RECORD_ERROR - 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    table = read_coefficients(os.path.join(CASES, "coef_default.txt"))
    bank0 = [table[name] for name in ("b0", "b1", "b2", "b3", "a1", "a2", "a3")]
    bank1 = [int(round(c * 0.75)) for c in bank0[:4]] + bank0[4:]
    garbage = [0x7FFFFF, -0x800000, 0x123456, -0x2468A, 0x400000, -0x300000, 0x0ABCDE]
    load_step = read_case(os.path.join(CASES, "load_step.txt"))
    windup = read_case(os.path.join(CASES, "clamp_windup.txt"))
    release = read_case(os.path.join(CASES, "load_release_full_scale.txt"))
    six_phase = read_coefficients(os.path.join(CASES, "coef_s6_1m.txt"))
    bank_s6 = [six_phase[name] for name in ("b0", "b1", "b2", "b3", "a1", "a2", "a3")]

    for run, with_rail_one in (("busy", True), ("idle", False)):
        rails = [rail_zero(bank0, bank1, garbage, load_step, windup, bank_s6)]
        if with_rail_one:
            rails.append(rail_one(bank0, bank1, garbage, release))
        write_run(args.out, run, rails)


def rail_zero(bank0, bank1, garbage, load_step, windup, bank_s6):
    plan = RailPlan(0, 600, bank0, bank1)
    plan.write_bank(5, 0, bank0)
    plan.write_bank(5, 1, bank1)
    plan.set_cfg(6, droop=2000, dmax=0x4000)
    plan.drive_count(6, 12)
    plan.set_state(20, RAIL_SOFT_START)

    # The driving count changes every 60 samples, in a hand-over cycle or next to one
    for index, count in enumerate((6, 3, 8, 1, 4, 12, 2, 9, 0, 5, 11)):
        handover = 57 + 50 * 60 * (index + 1)
        plan.drive_count(handover + (0, -1, 1)[index % 3], count)
    drive(plan, load_step, 0, 700, first=57, spacing=50, boundary_offset=27, state_run=200,
          swaps=[(300, 1), (500, 0)], bank_values=(bank0, bank1), garbage=garbage, period_change=(600, 480))
    cycle = plan.last_cycle + 100

    # Fault, a sample that must produce nothing, and a new soft start with the windup case
    plan.set_state(cycle, RAIL_FAULT, PROT_HICCUP)
    plan.sample(cycle + 30, 1500, 1600)
    plan.set_cfg(cycle + 60, dmax=0x1200, droop=0, period=480)
    plan.drive_count(cycle + 60, 4)
    plan.set_state(cycle + 100, RAIL_SOFT_START)
    drive(plan, windup, 200, 1000, first=cycle + 137, spacing=50, boundary_offset=cycle + 103,
          state_run=None, swaps=[], bank_values=(bank0, bank1), garbage=garbage, period_change=None)
    cycle = plan.last_cycle + 60

    # Hold and overrun on rail 0
    burst(plan, cycle, 1590, 1600)
    cycle = plan.last_cycle + 100
    busy_window(plan, cycle, 1590, 1600)
    busy_window(plan, plan.last_cycle + 101, 1610, 1600)

    # Normalized error saturates at Nd = 1, and Nd = 0 acts as 1
    cycle = plan.last_cycle + 100
    plan.set_cfg(cycle, dmax=0xE000)
    saturation(plan, cycle + 50)

    # Soft start from 0 V on the six-phase set, with boost holding the duty at DMIN
    cycle = plan.last_cycle + 100
    plan.set_state(cycle, RAIL_OFF)
    plan.write_bank(cycle + 10, 1, bank_s6)
    plan.set_cfg(cycle + 20, dmin=0, dmax=0x4000, boost_en=1, thr=30, shift=4, droop=0x1000, period=600,
                 bank=1)
    plan.drive_count(cycle + 20, 6)
    plan.set_state(cycle + 60, RAIL_SOFT_START)
    boost_at_dmin(plan, cycle + 60)

    preset_starts(plan, plan.last_cycle + 100)
    changing_drive(plan, plan.last_cycle + 100, bank0)
    history_rule(plan, plan.last_cycle + 100)
    feedforward_moves(plan, plan.last_cycle + 100)
    every_ratio(plan, plan.last_cycle + 100)
    soft_start_rule(plan, plan.last_cycle + 100)
    average_rule(plan, plan.last_cycle + 100)
    return plan


def rail_one(bank0, bank1, garbage, release):
    plan = RailPlan(1, 700, bank1, bank0)
    plan.write_bank(8, 0, bank1)
    plan.write_bank(8, 1, bank0)
    plan.set_cfg(9, period=700, droop=0, dmax=0x4000, boost_en=1, thr=40, shift=6)
    plan.drive_count(9, 3)

    # Rail 1 commits a target of its own above its first sample
    plan.set_vtarget(10, 4095)
    plan.set_state(31, RAIL_SOFT_START)
    for index in range(3):
        burst(plan, 400 + 2000 * index, 3890, 3900)
    busy_window(plan, 6000, 3890, 3900)
    busy_window(plan, 6301, 3910, 3900)

    # Boost works on the raw error while the filter sees it scaled
    plan.drive_count(7000 + 53 * 350 + 20, 7)
    drive(plan, release, 600, 1300, first=7000, spacing=53, boundary_offset=7011, state_run=50,
          swaps=[(200, 1)], bank_values=(bank1, bank0), garbage=garbage, period_change=(400, 1100))
    cycle = plan.last_cycle + 100
    plan.set_state(cycle, RAIL_FAULT, PROT_HICCUP)
    for index in range(5):
        plan.sample(cycle + 10 + 7 * index, 4095, 3900)
    plan.set_state(cycle + 200, RAIL_OFF)
    preset_starts(plan, cycle + 300)
    return plan


# Preset cases: VIN_GAIN, DMIN, DMAX, first code, the target's steps per sample, first sample in
# an own cycle. 11185 is 12 V, 22369 is 6 V, and 6711 and 29826 are the ends of the legal range.
PRESET_CASES = (
    (11185, 0, 0x4000, 1440, 2, False),
    (11185, 0, 0x4000, 1440, 2, True),
    (11185, 0, 0x4000, 240, 4, False),
    (0, 1000, 0x4000, 1440, 0, False),
    (0, 1000, 0x4000, 1440, 0, True),
    (22369, 0, 0x1200, 3000, 0, False),
    (11185, 5000, 3000, 1440, 0, True),
    (29826, 0, 0xE000, 4095, 0, False),
    (6711, 0, 0xE000, 100, 1, True),
    (6710, 300, 0xE000, 1440, 1, False),
    (29827, 0, 0xE000, 1440, 0, True),
    (12, 0, 0xE000, 1440, 0, False),
)


def preset_starts(plan, cycle):
    """Soft starts from a preset, six outputs each, then one whose first update is abandoned."""
    for vin_gain, dmin, dmax, code, step, own in PRESET_CASES:
        cycle = soft_start(plan, cycle, vin_gain, dmin, dmax, code, step, own, samples=6)

    # Abandoned before its duty, then a new soft start presets from its own first sample
    plan.set_state(cycle, RAIL_FAULT, PROT_HICCUP)
    plan.set_cfg(cycle + 10, dmin=0, dmax=0x4000)
    plan.set_feedforward(cycle + 12, 11185)
    plan.set_state(cycle + 30, RAIL_SOFT_START)
    first = cycle + 40 + (0 if own_cycle(plan.rail, cycle + 40) else 1)
    plan.sample(first, 1700, 1700)
    plan.set_state(first + 5, RAIL_FAULT, PROT_HICCUP)
    plan.set_state(first + 60, RAIL_SOFT_START)
    code = 1200
    for index in range(6):
        plan.sample(first + 100 + 50 * index, code - index, code + index)
    plan.set_feedforward(first + 500, 0)
    plan.last_cycle = first + 500


def soft_start(plan, cycle, vin_gain, dmin, dmax, code, step, own, samples):
    plan.set_state(cycle, RAIL_FAULT, PROT_HICCUP)
    plan.set_cfg(cycle + 10, dmin=dmin, dmax=dmax)
    plan.set_feedforward(cycle + 12, vin_gain)
    plan.set_state(cycle + 30, RAIL_SOFT_START)
    first = cycle + 40
    if own_cycle(plan.rail, first) != own:
        first += 1
    for index in range(samples):
        plan.sample(first + 50 * index, code, code + step * index)
    return first + 50 * samples + 50


# Driving counts of the sweep, all thirteen values with 5, 7 and 11 more than once
SWEEP_COUNTS = (1, 4, 5, 12, 7, 2, 11, 3, 0, 9, 6, 10, 8, 1, 5, 7, 11, 4)


def changing_drive(plan, cycle, bank):
    """Nd changing from sample to sample in soft start and in run, a replaced and a held sample
    next to Nd changes, and a restart at another Nd."""
    plan.set_state(cycle, RAIL_FAULT, PROT_HICCUP)
    plan.write_bank(cycle + 5, 0, bank)
    plan.set_cfg(cycle + 10, dmin=0, dmax=0xE000, boost_en=0, thr=0, shift=0, droop=0, period=600, bank=0)
    plan.set_feedforward(cycle + 12, 11185)
    plan.drive_count(cycle + 20, SWEEP_COUNTS[0])
    plan.set_state(cycle + 30, RAIL_SOFT_START)

    # A new Nd 7 cycles before every hand-over, so nearly every output rescales
    first = cycle + 40
    for index in range(4 * len(SWEEP_COUNTS)):
        at = first + 50 * index
        if index:
            plan.drive_count(at - 7, SWEEP_COUNTS[index % len(SWEEP_COUNTS)])
        if index == len(SWEEP_COUNTS):
            plan.set_state(at - 25, RAIL_RUN)
        error = round(8 * math.sin(0.7 * index + 0.5)) or 2
        plan.sample(at, 1600 - error, 1600)
    cycle = first + 50 * 4 * len(SWEEP_COUNTS) + 50

    # The sample at +3 is held at Nd 9 and replaced by the one at +6 at Nd 4. A replaced sample is
    # no output, so the output of +6 is compared with Nd 2 of +0, and the one of +100 (Nd 11) with Nd 4.
    plan.drive_count(cycle - 7, 2)
    plan.sample(cycle, 1594, 1600)
    plan.drive_count(cycle + 2, 9)
    plan.sample(cycle + 3, 1608, 1600)
    plan.drive_count(cycle + 5, 4)
    plan.sample(cycle + 6, 1590, 1600)
    plan.drive_count(cycle + 60, 11)
    plan.sample(cycle + 100, 1605, 1600)

    # The sample at +203 is held at Nd 1 and still rescales, and so does the output of +300 (Nd 7)
    plan.sample(cycle + 200, 1593, 1600)
    plan.drive_count(cycle + 202, 1)
    plan.sample(cycle + 203, 1609, 1600)
    plan.drive_count(cycle + 250, 7)
    plan.sample(cycle + 300, 1596, 1600)
    plan.sample(cycle + 350, 1603, 1600)

    # Stopped at Nd 7 and restarted at Nd 5. The first output after the restart has no change.
    stop = cycle + 400
    plan.set_state(stop, RAIL_FAULT, PROT_HICCUP)
    plan.drive_count(stop + 20, 5)
    plan.set_state(stop + 40, RAIL_SOFT_START)
    first = stop + 50
    for index, count in enumerate((5, 1, 12, 7, 3, 11)):
        if index:
            plan.drive_count(first + 50 * index - 7, count)
        plan.sample(first + 50 * index, 1524 + 3 * (index % 2), 1530)
    cycle = first + 350

    plan.last_cycle = cycle


def count_circuit(counts):
    """Counts in which every ordered pair, a count after itself included, follows once."""
    unused = {count: list(counts) for count in counts}
    path = []
    stack = [counts[0]]
    while stack:
        count = stack[-1]
        if unused[count]:
            stack.append(unused[count].pop())
        else:
            path.append(stack.pop())
    return path[::-1]


def every_ratio(plan, cycle):
    """Every change of N' from 1 to 12 to every other, so every entry of the ratio table is read,
    in run with the level from VIN_GAIN and small errors."""
    counts = count_circuit(list(range(1, 13)))
    plan.set_state(cycle, RAIL_FAULT, PROT_HICCUP)
    plan.set_cfg(cycle + 10, dmin=0, dmax=0xE000, boost_en=0, thr=0, shift=0, droop=0, period=600, bank=0)
    plan.set_feedforward(cycle + 12, 11185)
    plan.drive_count(cycle + 20, counts[0])
    plan.set_state(cycle + 30, RAIL_SOFT_START)
    first = cycle + 40
    for index, count in enumerate(counts):
        at = first + 50 * index
        if index:
            plan.drive_count(at - 7, count)
        if index == 4:
            plan.set_state(at - 25, RAIL_RUN)
        error = round(5 * math.sin(0.9 * index + 0.3)) or 1
        plan.sample(at, 1600 - error, 1600)
    plan.last_cycle = first + 50 * len(counts) + 50


# Scripts of the history rule: VIN_GAIN, DMIN, DMAX, outputs in soft start, and per sample the
# driving count, the error and any limits set 20 cycles before its hand-over ("between") or 6
# cycles after it ("during", so only the next sample latches them).
RULE_SCRIPTS = (
    # Rescales on outputs 1 and 2 of a soft start. The first error moves A off d0, so Y0 moves too.
    (11185, 0, 0x4000, 6, ((3, 40), (1, 6), (6, -10), (6, 2), (6, 0), (6, 1), (6, -1), (6, 0))),
    # The preset off with Y0 at DMIN, and a rescale on output 2 only
    (0, 0x0600, 0x4000, 4, ((2, 25), (2, -8), (5, 12), (5, 0), (5, 3), (5, -2), (5, 0))),
    # Freezes at both limits, then DUTY_LIMIT moved across the history between samples and once
    # while an update runs
    (11185, 0x0800, 0x2000, 2, ((2, 0), (2, 1), (2, 150), (2, 150), (2, 150), (2, 3), (2, -150), (2, -150),
                                (2, -150), (2, -2), (2, 4), (2, 0), (2, -3, ("between", 0x0800, 0x0C00)), (2, -2),
                                (2, 5), (2, -1), (2, 2, ("between", 0x1800, 0x2000)), (2, -2), (2, 3),
                                (2, 2, ("during", 0x0800, 0x2000)), (2, 0), (2, 1), (2, 0))),
    # A fast add from one phase while frozen at DMAX, and a shed while frozen at DMIN
    (11185, 0x0400, 0x2400, 2, ((1, 0), (1, 0), (1, 40), (1, 40), (12, 400), (12, 300), (2, -1200), (2, -150),
                                (2, -100), (2, 0), (2, 2), (4, 1), (4, 0), (12, 0), (12, 1))),
    # Crossed limits in run, with a change of Nd while they hold
    (11185, 0, 0x4000, 2, ((4, 0), (4, 2), (4, -3), (4, 5, ("between", 0x5000, 0x4000)), (4, -200), (6, 300),
                           (6, -5, ("between", 0, 0x4000)), (6, 3), (6, 0), (6, -2))),
)


def history_rule(plan, cycle):
    """Soft starts that go to run after a few outputs, each driven by one of the scripts."""
    code = 1600
    for vin_gain, dmin, dmax, soft, steps in RULE_SCRIPTS:
        plan.set_state(cycle, RAIL_FAULT, PROT_HICCUP)
        plan.set_cfg(cycle + 10, dmin=dmin, dmax=dmax)
        plan.set_feedforward(cycle + 12, vin_gain)
        plan.drive_count(cycle + 20, steps[0][0])
        plan.set_state(cycle + 30, RAIL_SOFT_START)
        first = cycle + 40
        for index, (count, error, *limits) in enumerate(steps):
            at = first + 50 * index
            if index and count != steps[index - 1][0]:
                plan.drive_count(at - 7, count)
            if index == soft:
                plan.set_state(at - 25, RAIL_RUN)
            for when, low, high in limits:
                plan.set_cfg(at + (6 if when == "during" else -20), dmin=low, dmax=high)
            plan.sample(at, code - error, code)
        cycle = first + 50 * len(steps) + 50
    plan.last_cycle = cycle


# Soft starts against the committed target: VIN_GAIN, DMIN, DMAX, VTARGET, outputs in soft start,
# and per sample the driving count, T, the sample and any settings committed 20 cycles before its
# hand-over ("between"), in the cycle before it ("before") or 6 cycles after it ("during"). The
# first sample of each soft start has T equal to its code, as T is loaded from it.
SOFT_START_SCRIPTS = (
    # A rising ramp with the preset on that lags, then overtakes, with T reaching VTARGET and one
    # above it. It is pinned above DMAX twice, once while DMAX is lowered.
    (11185, 0x0800, 0x2000, 1700, 16, ((2, 1000, 1000), (2, 1050, 1000), (2, 1100, 950), (2, 1150, 1000),
                                       (2, 1200, 1150), (2, 1250, 1400), (2, 1300, 1450), (2, 1350, 1400),
                                       (2, 1400, 1390, ("limits", "between", 0x0800, 0x0900)), (2, 1450, 1447),
                                       (2, 1500, 1500, ("limits", "between", 0x0800, 0x2000)), (2, 1600, 1600),
                                       (2, 1700, 1850), (2, 1700, 1700), (2, 1701, 1850), (2, 1701, 1701),
                                       (2, 1700, 1700))),
    # A ramp down from a pre-charge with the preset off, which freezes at DMIN, then is pinned at a
    # lowered DMAX under a load step, then T at VTARGET
    (0, 0, 0x4000, 1200, 12, ((4, 1500, 1500), (4, 1460, 1500), (4, 1420, 1470), (4, 1380, 1420),
                              (4, 1340, 1380), (4, 1300, 1330, ("limits", "between", 0, 0x0600)), (4, 1260, 1180),
                              (4, 1220, 1150), (4, 1200, 1230, ("limits", "between", 0, 0x4000)), (4, 1200, 1205),
                              (4, 1200, 1200), (4, 1200, 1200), (4, 1200, 1200), (4, 1200, 1200))),
    # The same ramp down with the preset on, above a lowered DMAX with the error pointing back,
    # then frozen at DMIN and pinned at DMAX
    (11185, 0x0800, 0x2000, 1200, 12, ((4, 1500, 1500), (4, 1460, 1462, ("limits", "between", 0x0800, 0x0C00)),
                                       (4, 1420, 1423), (4, 1380, 1300, ("limits", "between", 0x0800, 0x2000)),
                                       (4, 1340, 1250), (4, 1300, 1330), (4, 1260, 1360), (4, 1220, 1340),
                                       (4, 1200, 1210), (4, 1200, 1200), (4, 1200, 1200), (4, 1200, 1200),
                                       (4, 1200, 1200), (4, 1200, 1200))),
    # VIN_GAIN taken to 0 in the cycle before the first sample, so the preset is off and the ramp
    # down freezes at DMIN. VTARGET committed above T during the first update, VIN_GAIN made legal
    # and a change of Nd do not move the history rule.
    (11185, 0, 0x4000, 1300, 12, ((3, 1500, 1500, ("feedforward", "before", 0), ("vtarget", "during", 1700)),
                                  (3, 1480, 1560), (3, 1460, 1540), (3, 1440, 1470, ("feedforward", "between", 11185)),
                                  (3, 1420, 1500), (6, 1400, 1480), (6, 1380, 1300), (6, 1360, 1380),
                                  (6, 1340, 1340, ("vtarget", "between", 1300)), (6, 1320, 1330), (6, 1300, 1300),
                                  (6, 1300, 1300), (6, 1300, 1300), (6, 1300, 1300))),
    # A first sample at a VTARGET committed in the cycle before it, with the preset off, and
    # VTARGET lowered below T between samples. It freezes at DMIN and is pinned above DMAX as any
    # other soft start.
    (0, 0x0800, 0x2000, 1400, 10, ((2, 1500, 1500, ("vtarget", "before", 1500)), (2, 1500, 1600), (2, 1500, 1580),
                                   (2, 1500, 1560, ("vtarget", "between", 1000)), (2, 1450, 1300),
                                   (2, 1400, 1260), (2, 1300, 1300), (2, 1200, 1250), (2, 1100, 1110),
                                   (2, 1000, 1010, ("vtarget", "between", 1000)), (2, 1000, 1000),
                                   (2, 1000, 1000))),
    # A start under a DMAX below its preset that lags its ramp by 20 more codes every sample, so
    # it is pinned from its second output into run, and through a change of Nd there. The ramp
    # stops, and the filter's answer falls below DMAX while the error stays positive, so the rail
    # goes on pinning and a load step in run is pinned again. DMAX is then raised, so the next
    # duty shows y = hi rather than a frozen history, and an error of 0 ends the pinning.
    (11185, 0, 0x0A00, 1600, 8, ((4, 1000, 1000), (4, 1050, 1030), (4, 1100, 1060), (4, 1150, 1090),
                                 (4, 1200, 1120), (4, 1250, 1150), (4, 1300, 1180), (4, 1350, 1210),
                                 (4, 1400, 1240), (6, 1450, 1270), (6, 1450, 1270), (6, 1450, 1150),
                                 (6, 1450, 1250, ("limits", "between", 0, 0x4000)), (6, 1450, 1300),
                                 (6, 1450, 1400), (6, 1450, 1450), (6, 1450, 1450), (6, 1450, 1450))),
    # The same ramp with DMIN raised above DMAX for the last soft-start sample. Crossed limits come
    # first, so that output is not pinned, but its positive error keeps the rail pinning into run.
    # A sample above T then ends the pinning with a freeze at DMIN, and a later excursion above
    # DMAX freezes, which the next duty shows under a raised DMAX.
    (11185, 0, 0x0A00, 1600, 6, ((4, 1000, 1000), (4, 1050, 1030), (4, 1100, 1060), (4, 1150, 1090),
                                 (4, 1200, 1120), (4, 1250, 1150, ("limits", "between", 0x0B00, 0x0A00)),
                                 (4, 1300, 1180, ("limits", "between", 0, 0x0A00)), (4, 1350, 1210),
                                 (4, 1350, 1370), (4, 1350, 1000), (4, 1350, 1000),
                                 (4, 1350, 900, ("limits", "between", 0, 0x4000)), (4, 1350, 1350),
                                 (4, 1350, 1350))),
    # A soft start inside the limits whose last soft-start sample, 10 codes low, has DMIN raised
    # above DMAX. Its positive error starts pinning, so the first run output above DMAX is pinned,
    # which the next duty shows under a raised DMAX. Samples at the target then end the pinning.
    (11185, 0, 0x0D00, 1200, 3, ((4, 1200, 1200), (4, 1200, 1200),
                                 (4, 1200, 1190, ("limits", "between", 0x0E00, 0x0D00)),
                                 (4, 1200, 1188, ("limits", "between", 0, 0x0D00)),
                                 (4, 1200, 1197, ("limits", "between", 0, 0x4000)), (4, 1200, 1200),
                                 (4, 1200, 1200), (4, 1200, 1200))),
    # The same crossed limits on a run sample of a rail that is not pinning
    (11185, 0, 0x0D00, 1200, 2, ((4, 1200, 1200), (4, 1200, 1200), (4, 1200, 1200), (4, 1200, 1200),
                                 (4, 1200, 1190, ("limits", "between", 0x0E00, 0x0D00)),
                                 (4, 1200, 1188, ("limits", "between", 0, 0x0D00)),
                                 (4, 1200, 1197, ("limits", "between", 0, 0x4000)), (4, 1200, 1200),
                                 (4, 1200, 1200), (4, 1200, 1200))),
    # A start pinned under a lag of 3 codes into run. DMAX is lowered by 0x100 for a sample read at
    # the target, whose output still lies above it, so the rail goes on pinning and the next output
    # is pinned. A raised DMAX shows it in the duty after.
    (11185, 0, 0x0A00, 1600, 2, ((4, 1000, 1000), (4, 1050, 1047), (4, 1100, 1097),
                                 (4, 1150, 1150, ("limits", "between", 0, 0x0900)), (4, 1200, 1190),
                                 (4, 1250, 1247, ("limits", "between", 0, 0x4000)), (4, 1250, 1250),
                                 (4, 1250, 1250))),
    # The same with DMAX lowered by 0x200 and a sample 2 codes past the target
    (11185, 0, 0x0A00, 1600, 2, ((4, 1000, 1000), (4, 1050, 1047), (4, 1100, 1097),
                                 (4, 1150, 1152, ("limits", "between", 0, 0x0800)), (4, 1200, 1190),
                                 (4, 1250, 1247, ("limits", "between", 0, 0x4000)), (4, 1250, 1250),
                                 (4, 1250, 1250))),
)


def commit_actions(plan, at, actions):
    """Settings committed 20 cycles before the hand-over at a cycle, in the cycle before it, or 6
    cycles after it."""
    for kind, when, *fields in actions:
        cycle = at + {"during": 6, "before": -1, "between": -20}[when]
        if kind == "limits":
            plan.set_cfg(cycle, dmin=fields[0], dmax=fields[1])
        elif kind == "vtarget":
            plan.set_vtarget(cycle, fields[0])
        else:
            plan.set_feedforward(cycle, fields[0])


def soft_start_rule(plan, cycle):
    """Scripted soft starts, each from a fault."""
    for vin_gain, dmin, dmax, vtarget, soft, steps in SOFT_START_SCRIPTS:
        plan.set_state(cycle, RAIL_FAULT, PROT_HICCUP)
        plan.set_cfg(cycle + 10, dmin=dmin, dmax=dmax)
        plan.set_feedforward(cycle + 12, vin_gain)
        plan.set_vtarget(cycle + 14, vtarget)
        plan.drive_count(cycle + 20, steps[0][0])
        plan.set_state(cycle + 30, RAIL_SOFT_START)
        first = cycle + 40
        for index, (count, target, value, *actions) in enumerate(steps):
            at = first + 50 * index
            if index and count != steps[index - 1][0]:
                plan.drive_count(at - 7, count)
            if index == soft:
                plan.set_state(at - 25, RAIL_RUN)
            commit_actions(plan, at, actions)
            plan.sample(at, value, target)
        cycle = first + 50 * len(steps) + 50
    plan.last_cycle = cycle


# Duty average on an integrator (b0 and a1 of 1.0, so at Nd 1 the duty moves by 48 e and at Nd 12
# by 4 e). Per script: VIN_GAIN, boost threshold (None for boost off), outputs in soft start, and
# per sample the driving count, the error, the V of a rail current 20 cycles before its hand-over
# (or None) and any settings committed around it. A current as (V, offset) arrives offset cycles
# before the hand-over. VIN_GAIN is legal for the preset only, so every rescale is about A.
AVERAGE_SCRIPTS = (
    # From 4369 on one phase down to 1009 (a width of 9), which A learns in soft start with V = 0
    # and 1. In run it learns before the record, which neither a freeze above a DMAX of 1057, one
    # below a DMIN of 1000, nor errors of 17 and -17 set. An error of 16 with u at a DMAX of 1777
    # and V = 1 sets it, and -16 with u at a DMIN of 1009 moves A. V = 0 holds A from then on,
    # V = 1 moves it, and a fast add to twelve phases shows it. The currents of the record and the
    # one after it come 4 cycles and 0 cycles before their samples.
    (11185, None, 4, ((1, 0, None, ("feedforward", "during", 0)), (1, -70, None), (1, 0, 0), (1, 0, 1), (1, 0, 0),
                      (1, 2, 1, ("limits", "between", 0, 1057)), (1, -2, 1, ("limits", "between", 1000, 0x4000)),
                      (1, 17, 1, ("limits", "between", 0, 0x4000)), (1, -17, 1), (1, 0, 0),
                      (1, 16, (1, 4), ("limits", "between", 0, 1777)),
                      (1, -16, (0, 0), ("limits", "between", 1009, 0x4000)),
                      (1, 0, None, ("limits", "between", 0, 0x4000)), (1, 0, 0), (1, 0, 0), (1, 0, 1), (1, 0, 0),
                      (12, 0, 0), (12, 0, None), (12, 0, None), (6, 0, None), (6, 0, None), (6, 0, None))),
    # The preset off, so A starts at 0, with boost above 10 codes: a boosted sample neither moves
    # A nor sets the record, and neither does a sample with DMIN one above DMAX, while one at the
    # threshold does both
    (0, 10, 3, ((12, 0, None), (12, 100, None), (12, 12, 0), (12, 10, 0), (12, -12, 1), (12, 0, 0),
                (12, 0, 1, ("limits", "between", 441, 440)), (12, -10, 1, ("limits", "between", 0, 0x4000)),
                (12, 0, 0), (12, -5, 0), (4, 0, 0), (4, 0, None), (4, 0, 1))),
    # After that V = 1, a restart: the record is cleared with A, and V is 0 again, so the first run
    # sample, before any current, does not set the record and V = 0 learns. At the end V = 1 with
    # an error of 17 at Nd 3 moves A without setting the record, and an error of -16 sets it.
    (0, None, 1, ((12, 0, None), (12, 3, None), (12, 300, None), (12, 0, 0), (12, 0, 0), (12, -3, 0), (3, 0, 0),
                  (3, 0, None), (3, 0, None), (3, 17, 1), (3, -16, 1))),
    # At Nd 5 an error of one code moves u by 9.59 duty LSB, so from a duty of 96 it freezes 0.59 LSB
    # above a DMAX of 105 and below a DMIN of 87. Both trace the limit as u at the limit would, but
    # neither counts. Then u at a DMAX of 96 sets the record.
    (0, None, 1, ((5, 0, None), (5, 10, None), (5, 1, 1, ("limits", "between", 0, 105)),
                  (5, -1, 1, ("limits", "between", 87, 0x4000)), (5, 0, 1, ("limits", "between", 0, 96)),
                  (5, 0, 0, ("limits", "between", 0, 0x4000)))),
)


def average_rule(plan, cycle):
    """Scripted soft starts on an integrator written to bank 1, with boundaries and rail currents
    that carry V."""
    plan.set_state(cycle, RAIL_FAULT, PROT_HICCUP)
    plan.write_bank(cycle + 5, 1, [1 << 20, 0, 0, 0, 1 << 20, 0, 0])
    for vin_gain, threshold, soft, steps in AVERAGE_SCRIPTS:
        plan.set_cfg(cycle + 10, dmin=0, dmax=0x4000, boost_en=int(threshold is not None), thr=threshold or 0,
                     shift=0, droop=0, period=600, bank=1)
        plan.set_feedforward(cycle + 12, vin_gain)
        plan.drive_count(cycle + 20, steps[0][0])
        plan.set_state(cycle + 30, RAIL_SOFT_START)
        first = cycle + 40
        for index, (count, error, current, *actions) in enumerate(steps):
            at = first + 50 * index
            if index and count != steps[index - 1][0]:
                plan.drive_count(at - 7, count)
            if index == soft:
                plan.set_state(at - 25, RAIL_RUN)
            if current is not None:
                valley, offset = current if isinstance(current, tuple) else (current, 20)
                plan.boundary_current(at - offset, 100 + index, valley)
            commit_actions(plan, at, actions)
            plan.sample(at, 1600 - error, 1600)
        cycle = first + 50 * len(steps) + 30
        plan.boundary_current(cycle, 100, 1)
        cycle += 20
        plan.set_state(cycle, RAIL_FAULT, PROT_HICCUP)
    plan.last_cycle = cycle


def feedforward_moves(plan, cycle):
    """VIN_GAIN moved in run while a sample waits in the hold and between samples, to values
    outside the legal range and back, then a droop above the target, each with a change of Nd."""
    plan.set_state(cycle, RAIL_FAULT, PROT_HICCUP)
    plan.set_cfg(cycle + 10, dmin=0, dmax=0x4000, droop=0)
    plan.set_feedforward(cycle + 12, 11185)
    plan.drive_count(cycle + 20, 4)
    plan.set_state(cycle + 30, RAIL_SOFT_START)
    first = cycle + 40
    for index in range(3):
        plan.sample(first + 50 * index, 1600 - index, 1600)
    plan.set_state(first + 75, RAIL_RUN)

    # The sample at +3 is held at Nd 2 with 11185 and must not see 22369 written at +5
    at = first + 150
    plan.sample(at, 1598, 1600)
    plan.drive_count(at + 1, 2)
    plan.sample(at + 3, 1603, 1600)
    plan.set_feedforward(at + 5, 22369)

    # VIN_GAIN and Nd of every later sample, 20 and 7 cycles before its hand-over
    for index, (vin_gain, count) in enumerate(((22369, 6), (0, 3), (29827, 5), (6711, 1), (6711, 2))):
        at = first + 200 + 50 * index
        plan.set_feedforward(at - 20, vin_gain)
        plan.drive_count(at - 7, count)
        plan.sample(at, 1600 + 3 - 2 * index, 1600)

    # A droop of 2999 codes with R_LL 0xFFFF puts T - D below 0 at a change to 12 phases
    at = first + 450
    plan.set_cfg(at - 40, droop=0xFFFF)
    plan.current(at - 20, 3000)
    plan.drive_count(at - 7, 12)
    plan.sample(at, 1600, 1600)
    plan.current(at + 20, 0)
    plan.drive_count(at + 43, 4)
    plan.sample(at + 50, 1601, 1600)
    plan.set_cfg(at + 70, droop=0)
    plan.last_cycle = at + 100


def burst(plan, cycle, value, target):
    """Two samples 3 cycles apart (the second is held) and three within 6 (the middle one is replaced)."""
    plan.sample(cycle, value, target)
    plan.sample(cycle + 3, value - 5, target)
    plan.sample(cycle + 100, value + 3, target)
    plan.sample(cycle + 103, value - 9, target)
    plan.sample(cycle + 106, value + 7, target)
    plan.sample(cycle + 200, value, target)
    plan.last_cycle = cycle + 200


def busy_window(plan, cycle, value, target):
    """Samples at the last busy and the first free cycle of the hold rule, from a free rail."""
    rail = plan.rail
    first_free = free_after(rail, cycle)
    plan.sample(cycle, value, target)
    plan.sample(first_free - 1, value + 2, target)
    held_start = first_free
    after_held = free_after(rail, held_start)
    plan.sample(held_start, value - 4, target)
    plan.sample(after_held - 1, value + 6, target)
    plan.sample(free_after(rail, after_held), value - 1, target)
    plan.last_cycle = free_after(rail, after_held)


def boost_at_dmin(plan, start):
    """Output above a slow ramp for about 130 samples, so boost pins the duty at DMIN while the
    droop keeps moving, as in a soft start from 0 V that overshoots. From the ninth sample on the
    output lies below DMIN with a negative error, so the history is frozen for the rest of the
    segment."""
    first = start + 26
    sample_cycles = [first + 99 * k for k in range(200)]
    boundaries = list(range(start + 600, sample_cycles[-1], 600))
    for index, boundary in enumerate(boundaries):
        plan.add(boundary, BOUNDARY)
        load = round(1400 * math.sin(math.pi * index / 30)) if index < 30 else 100
        current_cycle = boundary + 2
        while any(0 <= c - current_cycle < 4 for c in sample_cycles):
            current_cycle += 1
        plan.current(current_cycle, load)
    for k, cycle in enumerate(sample_cycles):
        target = min(k * 2530 // 1000, 600)
        value = 0 if k < 6 else round(490 * (1 - math.exp(-(k - 6) / 30)))
        plan.sample(cycle, value, target)
    plan.last_cycle = sample_cycles[-1]


def saturation(plan, cycle):
    """Large errors at Nd = 1, 0 and 2, against the limit of the normalized error (2730 codes at Nd 1)."""
    for count, value, target in ((1, 0, 3000), (1, 4095, 800), (1, 1000, 3730), (1, 1000, 3731),
                                 (1, 3731, 1000), (0, 3900, 100), (0, 200, 3500), (2, 100, 4000),
                                 (2, 4000, 50)):
        plan.drive_count(cycle - 10, count)
        plan.sample(cycle, value, target)
        cycle += 50
    plan.drive_count(cycle, 12)
    plan.last_cycle = cycle


def drive(plan, case, first_index, last_index, first, spacing, boundary_offset, state_run, swaps,
          bank_values, garbage, period_change):
    """Replay a recorded case through one rail with boundaries, currents, bank swaps and a period change."""
    count = last_index - first_index
    sample_cycles = [first + spacing * n for n in range(count)]
    swap_at = {}
    for index, bank in swaps:
        swap_at[sample_cycles[index] + spacing // 2] = bank
    change_at = None
    if period_change:
        change_at = sample_cycles[period_change[0]] + spacing // 2 + 5
    period = plan.period
    boundary = boundary_offset
    while boundary < first:
        boundary += period
    boundaries = []
    cycle = boundary
    while cycle <= sample_cycles[-1]:
        boundaries.append(cycle)
        cycle += period
    # Commits happen at boundaries, so move each swap and period change to the next one
    boundary_events = {}
    for at, bank in swap_at.items():
        target = min(b for b in boundaries if b >= at)
        boundary_events.setdefault(target, []).append(("swap", bank))
    if change_at is not None:
        target = min(b for b in boundaries if b >= change_at)
        boundary_events.setdefault(target, []).append(("period", period_change[1]))

    items = [(b, 0, "boundary") for b in boundaries] + [(c, 1, "sample") for c in sample_cycles]
    items.sort()
    sample_number = 0
    pending_garbage = []
    for cycle, _, kind in items:
        if kind == "boundary":
            plan.add(cycle, BOUNDARY)
            for action, value in boundary_events.get(cycle, []):
                if action == "swap":
                    old = plan.cfg["bank"]
                    plan.set_cfg(cycle, bank=value)
                    plan.add(cycle + 2, CHECK_SWAP, 0, old, 1)
                    pending_garbage.append((old, cycle))
                else:
                    plan.set_cfg(cycle, period=value)
            load = case.load[first_index + min(sample_number, count - 1)]
            current = int(load * 16)
            current_cycle = cycle + 2
            while any(0 <= c - current_cycle < 4 for c in sample_cycles):
                current_cycle += 1

            # V is set for seven boundaries in ten, so both values reach the replay
            plan.current(current_cycle, current, int(boundaries.index(cycle) % 10 < 7))
        else:
            index = first_index + sample_number
            plan.sample(cycle, case.raw[index], case.target[index])
            if state_run is not None and sample_number == state_run:
                plan.set_state(cycle + 1, RAIL_RUN)
            # Two samples after a swap the old bank is free, so fill it with garbage
            for old, swap_cycle in list(pending_garbage):
                later = [c for c in sample_cycles if c > swap_cycle]
                if len(later) >= 2 and cycle == later[1]:
                    plan.write_bank(cycle - spacing // 2 + 20, old, garbage)
                    plan.add(cycle - spacing // 2 + 19, CHECK_SWAP, 1, old, 0)
                    pending_garbage.remove((old, swap_cycle))
                    restore = bank_values[0] if old == 0 else bank_values[1]
                    restore_cycle = cycle + spacing * 20 + spacing // 2
                    plan.write_bank(restore_cycle, old, restore)
            sample_number += 1
    plan.last_cycle = sample_cycles[-1]


def write_run(out, run, plans):
    stimulus = []
    expected = []
    seen = Counter()
    for plan in plans:
        outputs, errors, overrun, checks, cases = expected_outputs(plan)
        seen += cases
        stimulus += plan.events + checks
        for cycle, duty, ontime, trace in outputs:
            expected.append(f"{plan.rail} {cycle} {duty} {ontime} {trace}")
        for cycle, error in errors:
            expected.append(f"error {plan.rail} {cycle} {error}")
        expected.append(f"overrun {plan.rail} {overrun}")
    stimulus.sort(key=lambda event: (event[0], event[1]))
    end = max(event[0] for event in stimulus) + 200
    with open(os.path.join(out, f"comp_{run}.stim"), "w") as handle:
        for event in stimulus:
            fields = list(event) + [0] * (11 - len(event))
            handle.write(" ".join(str(int(v)) for v in fields) + "\n")
        handle.write(f"{end} 99 0 0 0 0 0 0 0 0 0\n")
    with open(os.path.join(out, f"comp_{run}.exp"), "w") as handle:
        handle.write("\n".join(expected) + "\n")
    duties = sum(1 for e in expected if not e.startswith(("overrun", "error")))
    missing = [case for case in RULE_CASES if not seen[case]]
    if missing:
        raise SystemExit(f"{run}: no output reaches " + ", ".join(missing))
    cases = ", ".join(f"{seen[case]} {case}" for case in RULE_CASES)
    print(f"{run}: {len(stimulus)} events, {duties} duties, {cases}")


if __name__ == "__main__":
    main()
