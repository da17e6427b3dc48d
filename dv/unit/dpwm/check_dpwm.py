#!/usr/bin/env python3
"""Check the nvr_dpwm testbench log against the modulator rules of the interface specification."""

import bisect
import sys
from collections import defaultdict

PHASE_OFF, PHASE_WAKE, PHASE_ACTIVE, PHASE_SHED, PHASE_ISOLATED = range(5)
RAIL_OFF, RAIL_SOFT_START, RAIL_RUN, RAIL_FAULT = range(4)
PROT_NORMAL, PROT_CROWBAR = 0, 1
PIPELINE = 4
ONTIME_MAX = (1 << 15) - 1


def bitrev4(value):
    return int(f"{value & 15:04b}"[::-1], 2)


class Timeline:
    """Values that change at logged cycles."""

    def __init__(self, initial=None):
        self.cycles = []
        self.values = []
        self.initial = initial

    def add(self, cycle, value):
        self.cycles.append(cycle)
        self.values.append(value)

    def at(self, cycle):
        index = bisect.bisect_right(self.cycles, cycle) - 1
        return self.values[index] if index >= 0 else self.initial

    def changes(self, first, last):
        low = bisect.bisect_left(self.cycles, first)
        high = bisect.bisect_right(self.cycles, last)
        return list(zip(self.cycles[low:high], self.values[low:high]))


class Checker:
    def __init__(self):
        self.passed = 0
        self.failed = 0
        self.shown = 0

    def ok(self, condition, message):
        if condition:
            self.passed += 1
        else:
            self.failed += 1
            if self.shown < 60:
                print(f"MISMATCH {message}")
                self.shown += 1
        return condition


def load(path):
    log = defaultdict(list)
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            kind = fields[0]
            if kind == "M":
                log["M"].append((int(fields[1]), fields[2]))
            else:
                log[kind].append(tuple(int(v) for v in fields[1:]))
    return log


def main():
    path = sys.argv[1] if len(sys.argv) > 1 else "dpwm.log"
    try:
        log = load(path)
    except OSError as error:
        print(f"cannot read {path}: {error}")
        print("0 passed, 1 failed")
        return 1
    check = Checker()
    phases = 12

    # Timelines of the stimulus
    cfg = Timeline()
    commits = []
    for cycle, _, commit, period, min_on, min_off, dead, skip, diode in log["K"]:
        cfg.add(cycle, dict(period=period, min_on=min_on, min_off=min_off, dead=dead, skip=skip, diode=diode))
        if commit:
            commits.append(cycle)
    ontimes = defaultdict(Timeline)
    for cycle, _, value, period in log["U"]:
        ontimes[period].add(cycle, value)
    all_ontimes = sorted(cycle for cycle, _, _, _ in log["U"])
    trims = [Timeline(0) for _ in range(phases)]
    for cycle, phase, value in log["H"]:
        trims[phase].add(cycle, value)
    states = [Timeline((PHASE_OFF, 0)) for _ in range(phases)]
    for cycle, phase, state, offset in log["Q"]:
        states[phase].add(cycle, (state, offset))
    rail = Timeline((RAIL_OFF, PROT_NORMAL))
    for cycle, _, state, prot in log["Y"]:
        rail.add(cycle, (state, prot))
    soft = Timeline(0)
    for cycle, _, value in log["R"]:
        soft.add(cycle, value)
    descending = Timeline(0)
    for cycle, _, value in log["D"]:
        descending.add(cycle, value)
    isolation = [Timeline(0) for _ in range(phases)]
    for cycle, phase, value in log["Z"]:
        isolation[phase].add(cycle, value)
    markers = log["M"]
    end = markers[-1][0] if markers else 0

    # Outputs
    outputs = [Timeline((0, 0, 0)) for _ in range(phases)]
    for cycle, phase, high, low, enable in log["O"]:
        outputs[phase].add(cycle, (high, low, enable))
        check.ok(not (high and low), f"@{cycle} phase {phase}: high and low together")
        check.ok(enable or not (high or low), f"@{cycle} phase {phase}: driven with enable low")
    starts = [[] for _ in range(phases)]
    for cycle, phase, skipped in log["T"]:
        starts[phase].append((cycle, skipped))
    boundaries = [cycle for cycle, _, _ in log["B"]]
    for cycle, _, count in log["B"]:
        check.ok(count == 0, f"@{cycle} boundary with master count {count}")
        check.ok(rail.at(cycle)[0] != RAIL_OFF, f"@{cycle} boundary while the rail is off")

    # Boundaries come every P while the rail stays on
    for first, second in zip(boundaries, boundaries[1:]):
        period = cfg.at(first)["period"]
        stayed_on = all(state != RAIL_OFF for _, (state, _) in rail.changes(first, second))
        if stayed_on and rail.at(first)[0] in (RAIL_SOFT_START, RAIL_RUN) and \
                rail.at(second)[0] in (RAIL_SOFT_START, RAIL_RUN):
            check.ok(second - first == period, f"@{second} boundary {second - first} after the last, P {period}")

    def segment(cycle):
        name = ""
        for at, text in markers:
            if at <= cycle:
                name = text
        return name

    def edges(phase, first, last):
        """Rises and falls of high and low between two cycles, inclusive."""
        result = {"high_rise": [], "high_fall": [], "low_rise": [], "low_fall": []}
        before = outputs[phase].at(first - 1)
        for cycle, value in outputs[phase].changes(first, last):
            if value[0] and not before[0]:
                result["high_rise"].append(cycle)
            if before[0] and not value[0]:
                result["high_fall"].append(cycle)
            if value[1] and not before[1]:
                result["low_rise"].append(cycle)
            if before[1] and not value[1]:
                result["low_fall"].append(cycle)
            before = value
        return result

    def between(cycles, first, last):
        """Whether a sorted list holds a cycle from first to last, inclusive."""
        low = bisect.bisect_left(cycles, first)
        return low < len(cycles) and cycles[low] <= last

    # A phase starts afresh at an enable rise, or when its rail leaves a fault with the enable kept
    restarts = [[] for _ in range(phases)]
    for phase in range(phases):
        before = (0, 0, 0)
        for cycle, value in zip(outputs[phase].cycles, outputs[phase].values):
            if value[2] and not before[2]:
                restarts[phase].append(cycle)
            before = value
    rail_before = (RAIL_OFF, PROT_NORMAL)
    for cycle, _, state, prot in log["Y"]:
        if rail_before[0] == RAIL_FAULT and state in (RAIL_SOFT_START, RAIL_RUN):
            for phase in range(phases):
                restarts[phase].append(cycle)
        rail_before = (state, prot)
    for cycles in restarts:
        cycles.sort()

    def pulsed_before(phase, cycle):
        """Whether the phase has driven high since it last started afresh."""
        index = bisect.bisect_right(restarts[phase], cycle) - 1
        since = restarts[phase][index] if index >= 0 else 0
        return bool(edges(phase, since, cycle - 1)["high_rise"])

    start_cycles = [[c for c, _ in starts[phase]] for phase in range(phases)]

    def sink_decided(start):
        """A period is a sink period when its deciding cycle has the rail descending and not rising."""
        return bool(descending.at(start - 1)) and not soft.at(start - 1)

    def skipped_sink_half(phase, cycle):
        """Whether the cycle lies before h in a sink period of the phase that has no pulse."""
        index = bisect.bisect_right(start_cycles[phase], cycle) - 1
        if index < 0 or index + 1 >= len(start_cycles[phase]):
            return False
        start, stop = start_cycles[phase][index], start_cycles[phase][index + 1]
        return sink_decided(start) and cycle < start + ((stop - start) >> 1) and \
            not edges(phase, start, stop - 1)["high_rise"]

    rail_offs = [cycle for cycle, _, state, _ in log["Y"] if state == RAIL_OFF]

    def master_count(cycle):
        """Master count from the last boundary, unknown when the rail was off since then."""
        index = bisect.bisect_right(boundaries, cycle) - 1
        if index < 0 or between(rail_offs, boundaries[index], cycle):
            return None
        return cycle - boundaries[index]

    def period_of(cycle):
        """P a period starting in this cycle runs with."""
        return cfg.at(cycle)["period"]

    def quiet(phase, first, last):
        """Normal modulation throughout, offsets may move."""
        if rail.at(first) != (RAIL_RUN, PROT_NORMAL) or rail.changes(first, last):
            return False
        if states[phase].at(first)[0] != PHASE_ACTIVE:
            return False
        if any(value[0] != PHASE_ACTIVE for _, value in states[phase].changes(first + 1, last)):
            return False
        return not isolation[phase].at(last)

    def period_for(start, length):
        """The P whose length range holds this period, old or new around a commit."""
        candidates = {period_of(start)}
        for cycle in commits:
            if start - 2 * 1500 <= cycle <= start + 2:
                candidates.add(cfg.at(cycle - 1)["period"])
                candidates.add(cfg.at(cycle)["period"])
        fits = [p for p in candidates if p - (p >> 2) <= length <= p + (p >> 2)]
        return fits[0] if len(fits) == 1 else None

    def widths_of(commands):
        """Every width a set of commands can give, with and without the dither count."""
        if commands is None:
            return None
        return set().union(*({x >> 4} | ({(x >> 4) + 1} if x & 15 else set()) for x in commands))

    dither = defaultdict(list)
    widths = defaultdict(list)
    pulses_checked = defaultdict(int)
    skip_holds = defaultdict(int)

    for phase in range(phases):
        periods = starts[phase]
        for index in range(len(periods) - 1):
            start, _ = periods[index]
            stop, skipped = periods[index + 1]
            length = stop - start
            label = f"phase {phase} period at {start} ({segment(start)})"
            if not quiet(phase, start - 1, stop):
                continue
            settings = cfg.at(start)
            period = period_for(start, length)
            if not check.ok(period is not None, f"{label}: length {length} fits no period in force"):
                continue
            state, offset = states[phase].at(start)

            # Length from the realignment rule
            count = master_count(start)
            if count is not None and not states[phase].changes(start - 2, start + 2):
                miss = (count - offset) % period
                if miss > period // 2:
                    miss -= period
                limit = period >> 2
                expected = period - max(-limit, min(limit, miss))
                # The sign of a miss of exactly P/2 is not fixed, so both directions pass
                allowed = {expected, period + limit} if miss == period // 2 else {expected}
                if not any(abs(start - c) <= 2 for c in commits) and period == period_of(start):
                    check.ok(length in allowed, f"{label}: length {length}, expected {sorted(allowed)} "
                             f"(P {period}, master count {count}, offset {offset})")

            # On-time in force at each edge, from the on-time of this period's P
            found = edges(phase, start, stop - 1)
            rises = found["high_rise"]
            falls = found["high_fall"]
            if not check.ok(len(rises) <= 1 and len(falls) <= 1,
                            f"{label}: {len(rises)} rises and {len(falls)} falls in one period"):
                continue
            check.ok(bool(skipped) == (not rises), f"{label}: skipped flag {skipped} with {len(rises)} rises")
            timeline = ontimes[period]

            def command(edge):
                """Commands that may set this edge, with the trim of the period start or of the edge."""
                if any(edge - 2 * PIPELINE <= c <= edge for c in all_ontimes):
                    return None
                value = timeline.at(edge - PIPELINE)
                if value is None:
                    return None
                return {max(0, min(value + trims[phase].at(at), ONTIME_MAX)) for at in (start, edge - PIPELINE)}

            def limited(width):
                return max(settings["min_on"], min(width, length - settings["min_off"]))

            # The skip decision is taken at the period start and holds through the period
            start_widths = widths_of(command(start))
            if any(start - 4 <= c <= start + 4 for c in commits):
                start_widths = None
            if start_widths is not None and all(w < settings["skip"] for w in start_widths):
                check.ok(not rises, f"{label}: pulse at {rises[:1]} in a period that started skipped")
                if rises:
                    continue
                arrivals = [c for c in all_ontimes if start < c < stop]
                if any(all(w >= settings["skip"] for w in widths_of({timeline.at(c)})) for c in arrivals):
                    skip_holds[settings["diode"]] += 1
                if any(start - 2 <= c <= stop for c in commits) or sink_decided(start):
                    continue
                hold = outputs[phase].changes(start + settings["dead"] + 1, stop - 1)
                level = outputs[phase].at(start + settings["dead"] + 1)
                expected_level = (0, 0, 1) if settings["diode"] or not pulsed_before(phase, start) else (0, 1, 1)
                check.ok(level == expected_level and not hold,
                         f"{label}: skipped period holds {level} with changes {hold[:3]}, expected {expected_level}")
                continue

            half = length >> 1
            edge_for_rise = rises[0] if rises else start + half
            commands = command(edge_for_rise)
            if commands is None or (falls and command(falls[0]) != commands):
                continue
            x = min(commands)
            if len(commands) > 1 and rises and falls:
                # Trim moved inside the period, take the command that fits the pulse
                for value in sorted(commands):
                    if falls[0] - rises[0] in ((value >> 4), (value >> 4) + 1):
                        x = value
            base = x >> 4
            fraction = x & 15
            choices = {base} | ({base + 1} if fraction else set())
            skip_all = all(w < settings["skip"] for w in choices)
            # Below MIN_ON the light-load count decides, which is checked on its own further down
            bound = max(settings["skip"], settings["min_on"])
            if not rises:
                if start_widths is not None:
                    check.ok(not all(w >= bound for w in start_widths),
                             f"{label}: no pulse, on-time at the period start not below SKIP {settings['skip']} "
                             f"or MIN_ON {settings['min_on']}")
                else:
                    check.ok(not all(w >= bound for w in choices), f"{label}: no pulse, on-time {x / 16:.4f} "
                             f"counts is not below SKIP {settings['skip']} or MIN_ON {settings['min_on']}")
                continue
            if not falls:
                check.ok(False, f"{label}: rise at {rises[0]} without a fall in the period")
                continue
            if start_widths is None:
                check.ok(not skip_all, f"{label}: pulse with on-time {x / 16:.4f} below SKIP {settings['skip']}")
            rise = rises[0] - start
            fall = falls[0] - start
            width = fall - rise
            # A period that started with a pulse keeps it at MIN_ON when the duty drops below SKIP
            allowed = sorted({limited(w) for w in choices})

            # A commit between the start and the fall acts on the edges still ahead, with the limits
            # of either setting or the high time raised to a new MIN_ON
            if any(start < c <= falls[0] for c in commits):
                later = cfg.at(falls[0])
                both = set(allowed) | {max(later["min_on"], min(w, length - later["min_off"])) for w in choices}
                rise_places = sorted({half - (w + 1) // 2 for w in both})
                fall_places = sorted({half + w // 2 for w in both} | {rise + later["min_on"]})
                check.ok(rise in rise_places and fall in fall_places, f"{label}: rise at +{rise}, fall at +{fall} "
                         f"across a commit, expected a rise at +{rise_places} and a fall at +{fall_places}")
                check.ok(width >= min(settings["min_on"], later["min_on"]), f"{label}: width {width} below MIN_ON "
                         f"{settings['min_on']} and {later['min_on']} across a commit")
                pulses_checked[segment(start)] += 1
                allowed = []
            match = [w for w in allowed if rise == half - (w + 1) // 2 and fall == half + w // 2]

            # A rise held back to keep MIN_OFF after a commit, with the fall at its place or the width kept
            previous = edges(phase, start - 2 * length, rises[0] - 1)["high_fall"]
            if not match and previous:
                for w in allowed:
                    held = previous[-1] + settings["min_off"] - start
                    if half - (w + 1) // 2 < held == rise and fall in (half + w // 2, rise + w):
                        match = [w]
            if allowed:
                check.ok(bool(match), f"{label}: rise at +{rise}, fall at +{fall}, width {width}, expected width "
                         f"{allowed} at +{[half - (w + 1) // 2 for w in allowed]} and +{[half + w // 2 for w in allowed]} "
                         f"(on-time {x / 16:.4f}, L {length})")
                check.ok(width >= settings["min_on"], f"{label}: width {width} below MIN_ON")
                pulses_checked[segment(start)] += 1
                if fraction and limited(base) != limited(base + 1) and match:
                    dither[phase].append((index, fraction, int(width == limited(base + 1)), start))
                if limited(base) == base and limited(base + 1) == base + 1:
                    widths[phase].append((index, x, width))

            # Dead time on both edges and minimum off-time
            dead_rise = cfg.at(rises[0])["dead"]
            dead_fall = cfg.at(falls[0])["dead"]
            low = edges(phase, start - 80, stop + 80)
            before_rise = [c for c in low["low_fall"] if c <= rises[0]]
            if outputs[phase].at(rises[0] - dead_rise - 1)[1]:
                check.ok(bool(before_rise) and before_rise[-1] == rises[0] - dead_rise,
                         f"{label}: low side off at {before_rise[-1:]} for the rise at {rises[0]}, "
                         f"dead time {dead_rise}")
            after_fall = [c for c in low["low_rise"] if c >= falls[0]]
            check.ok(bool(after_fall) and after_fall[0] == falls[0] + dead_fall,
                     f"{label}: low side on at {after_fall[:1]} after the fall at {falls[0]}, "
                     f"dead time {dead_fall}")
            previous = edges(phase, start - 2 * length, rises[0] - 1)["high_fall"]
            if previous:
                check.ok(rises[0] - previous[-1] >= settings["min_off"],
                         f"{label}: off time {rises[0] - previous[-1]} below MIN_OFF {settings['min_off']}")

    # Dither spreads the fraction over every 16 periods
    for phase, records in dither.items():
        runs = [[]]
        for record in records:
            if runs[-1] and record[3] - runs[-1][-1][3] > 2 * 1500:
                runs.append([])
            runs[-1].append(record)
        for run in runs:
            fits = [k0 for k0 in range(16)
                    if all((bitrev4(k0 + index) < fraction) == bool(long) for index, fraction, long, _ in run)]
            if not fits:
                best = max(range(16), key=lambda k0: sum((bitrev4(k0 + i) < f) == bool(g) for i, f, g, _ in run))
                wrong = [(c, f, g) for i, f, g, c in run if (bitrev4(best + i) < f) != bool(g)]
                detail = f", best fit leaves {len(wrong)} of {len(run)} wrong, first (cycle, f, long) {wrong[:3]}"
            else:
                detail = ""
            check.ok(bool(fits), f"phase {phase}: long pulses from {run[0][3]} do not follow bitrev4(k) < f "
                     f"for any k{detail}")
    for phase, records in widths.items():
        for position in range(len(records) - 15):
            window = records[position:position + 16]
            if window[-1][0] - window[0][0] != 15 or len({x for _, x, _ in window}) != 1:
                continue
            x = window[0][1]
            total = sum(w for _, _, w in window)
            check.ok(total == 16 * (x >> 4) + (x & 15),
                     f"phase {phase}: 16 pulses from period {window[0][0]} sum to {total}, expected "
                     f"{16 * (x >> 4) + (x & 15)} for on-time {x / 16:.4f}")

    # Realignment within two periods of a change of N or P
    changes = sorted({c for c, _, _, _ in log["Q"]} | set(commits))
    for phase in range(phases):
        cycles = [c for c, _ in starts[phase]]
        for change in changes:
            later = [c for c in cycles if c > change + 2]
            if len(later) < 4:
                continue
            if states[phase].at(later[3])[0] != PHASE_ACTIVE or rail.at(later[3]) != (RAIL_RUN, PROT_NORMAL):
                continue
            nxt = [c for c in changes if c > change]
            if nxt and nxt[0] <= later[3]:
                continue
            # The third start after the change is aligned: the first may still be an old-P period
            start = later[2]
            offset = states[phase].at(start)[1]
            check.ok(master_count(start) == offset,
                     f"phase {phase}: start at {start}, master count {master_count(start)}, offset {offset}, "
                     f"not aligned two periods after the change at {change} ({segment(change)})")

    # Shed: the phase finishes its period with its pulse, then stops driving
    for cycle, phase in log["F"]:
        shed = [c for c, (state, _) in zip(states[phase].cycles, states[phase].values)
                if state == PHASE_SHED and c <= cycle]
        if not check.ok(bool(shed), f"@{cycle} phase {phase}: shed done without a shed"):
            continue
        begin = shed[-1]
        period_starts = [c for c, _ in starts[phase] if c <= begin]
        first = period_starts[-1] if period_starts else begin
        rises = edges(phase, first, cycle)["high_rise"]
        check.ok(len(rises) == 1, f"@{cycle} phase {phase}: {len(rises)} pulses between the period start "
                 f"{first} and shed done")
        later = [c for c, _ in starts[phase] if begin < c < cycle + 10]
        check.ok(not [c for c in later if c > begin + 1 and c < cycle - 1],
                 f"phase {phase}: new period at {later} while shedding")
        after = outputs[phase].at(cycle + 1)
        check.ok(after[:2] == (0, 0), f"@{cycle} phase {phase}: {after} after shed done, expected PWM off")
        rises = edges(phase, cycle + 1, cycle + 2000)["high_rise"]
        wake = [c for c, (state, _) in zip(states[phase].cycles, states[phase].values) if c > cycle]
        if wake:
            rises = [c for c in rises if c < wake[0]]
        check.ok(not rises, f"phase {phase}: pulse at {rises[:1]} after shed done")

    # The stage enable is the phase state of the cycle before, high for waking, active and shedding
    present = (PHASE_WAKE, PHASE_ACTIVE, PHASE_SHED)
    enable_moves = 0
    for cycle, phase, state, _ in log["Q"]:
        previous = states[phase].at(cycle - 1)[0]
        conditions = (rail.at(cycle - 1), rail.at(cycle))
        if previous == state or any(c[0] == RAIL_OFF or c[1] == PROT_CROWBAR for c in conditions):
            continue
        expected = (int(previous in present), int(state in present))
        seen = (outputs[phase].at(cycle)[2], outputs[phase].at(cycle + 1)[2])
        check.ok(seen == expected, f"@{cycle} phase {phase}: enable {seen[0]} then {seen[1]} as the state moves "
                 f"from {previous} to {state}, expected {expected[0]} then {expected[1]}")
        enable_moves += 1
    check.ok(enable_moves > 0, "no state move checked against the stage enable")

    # After the enable rises the low side stays off until the first pulse, except in the crowbar
    # and in the first half of a sink period without a pulse
    first_lows = 0
    sink_lows = 0
    for phase in range(phases):
        before = (0, 0, 0)
        pulsed = False
        waiting = False
        for cycle, value in zip(outputs[phase].cycles, outputs[phase].values):
            if value[2] and not before[2]:
                pulsed = False
                waiting = True
            if value[1] and not before[1] and rail.at(cycle - 1)[1] != PROT_CROWBAR:
                if not pulsed and skipped_sink_half(phase, cycle):
                    sink_lows += 1
                else:
                    check.ok(pulsed, f"@{cycle} phase {phase}: low side on before the first pulse since the enable rose")
                    if waiting:
                        first_lows += 1
                        waiting = False
            pulsed = pulsed or bool(value[0])
            before = value
    check.ok(first_lows > 0, "no first low side after an enable rise was seen")
    check.ok(sink_lows > 0, "no low side before a first pulse was seen in a sink period")
    print(f"enable moves checked: {enable_moves}, first low sides checked: {first_lows}, "
          f"in sink periods: {sink_lows}")

    # A duty that rises in a skipped period has waited for the next period start
    print("skipped periods held against a raised duty: " +
          ", ".join(f"diode {diode} {count}" for diode, count in sorted(skip_holds.items())))
    for diode in (0, 1):
        check.ok(skip_holds[diode] > 0, f"no raised duty held in a skipped period with diode emulation {diode}")

    # Wake: enable first, then the first period at the slot offset with no partial pulse
    for cycle, phase, state, offset in log["Q"]:
        if state != PHASE_WAKE:
            continue
        check.ok(outputs[phase].at(cycle + 2)[2] == 1, f"@{cycle} phase {phase}: enable not high while waking")
        active = [c for c, (s, _) in zip(states[phase].cycles, states[phase].values) if c > cycle and s == PHASE_ACTIVE]
        first = [c for c, _ in starts[phase] if c > cycle]
        if not active or not first:
            check.ok(False, f"@{cycle} phase {phase}: added phase never started")
            continue
        rises = edges(phase, cycle, first[0] - 1)["high_rise"]
        check.ok(not rises, f"@{cycle} phase {phase}: pulse at {rises[:1]} before its first period")
        check.ok(first[0] >= active[0], f"phase {phase}: first period at {first[0]} before the wake time ended")
        check.ok(master_count(first[0]) == offset, f"phase {phase}: first period at master count "
                 f"{master_count(first[0])}, offset {offset}")

    # Output priority
    for cycle, phase, value in log["Z"]:
        if not value:
            continue
        release = [c for c, v in isolation[phase].changes(cycle + 1, end) if not v]
        last = release[0] if release else end
        # PWM off in the next cycle, the enable one cycle later with the isolated state
        after = outputs[phase].at(cycle + 1)
        settled = outputs[phase].at(cycle + 2)
        changes_after = [v for c, v in outputs[phase].changes(cycle + 3, last) if v != (0, 0, 0)]
        check.ok(after[:2] == (0, 0) and settled == (0, 0, 0) and not changes_after,
                 f"@{cycle} phase {phase} isolated: outputs {after} next cycle, {settled} the cycle after, "
                 f"later {changes_after[:2]}")
    for cycle, _, state, prot in log["Y"]:
        following = [c for c, _ in rail.changes(cycle + 1, end)]
        last = following[0] if following else end
        for phase in range(phases):
            if isolation[phase].at(cycle):
                continue
            before = outputs[phase].at(cycle - 1)
            if prot == PROT_CROWBAR:
                dead = cfg.at(cycle)["dead"]
                settle = cycle + dead + 2
                level = outputs[phase].at(settle)
                if before[2]:
                    check.ok(level == (0, 1, 1), f"@{cycle} crowbar: phase {phase} at {level} after "
                             f"{dead + 2} cycles, expected low")
                else:
                    check.ok(level == (0, 0, 0), f"@{cycle} crowbar: phase {phase} enable raised ({level})")
                highs = [c for c, v in outputs[phase].changes(cycle + 1, last) if v[0]]
                check.ok(not highs, f"@{cycle} crowbar: phase {phase} high at {highs[:1]}")
            elif state in (RAIL_OFF, RAIL_FAULT):
                level = outputs[phase].at(cycle + 2)
                check.ok(level[0] == 0 and level[1] == 0, f"@{cycle} rail state {state}: phase {phase} at {level}")
                if state == RAIL_OFF:
                    check.ok(outputs[phase].at(cycle + 2)[2] == 0 or states[phase].at(cycle + 2)[0] != PHASE_OFF,
                             f"@{cycle} rail off: phase {phase} enable high")

    # Rising soft start. A period takes its mode from the level in the cycle before its first
    # count, the cycle that also decides whether it drives. A soft period never drives the low side.
    # A normal period turns the low side on DEAD after its fall, or holds low (off with DIODE_EMU)
    # through a skipped period.
    soft_cases = defaultdict(int)
    for phase in range(phases):
        periods = starts[phase]
        for index in range(len(periods) - 1):
            start, _ = periods[index]
            stop, _ = periods[index + 1]
            if segment(start) != "soft":
                continue
            if rail.at(start - 1) not in ((RAIL_SOFT_START, PROT_NORMAL), (RAIL_RUN, PROT_NORMAL)):
                continue
            if any(value[1] != PROT_NORMAL or value[0] not in (RAIL_SOFT_START, RAIL_RUN)
                   for _, value in rail.changes(start, stop)):
                continue
            if states[phase].at(start)[0] != PHASE_ACTIVE or states[phase].changes(start, stop):
                continue
            label = f"phase {phase} period at {start} (soft)"
            settings = cfg.at(start)
            found = edges(phase, start, stop - 1)
            levels = [outputs[phase].at(start)] + [v for _, v in outputs[phase].changes(start, stop - 1)]
            if soft.at(start - 1):
                check.ok(not any(v[1] for v in levels), f"{label}: low side driven in a soft start period")
                kind = "soft pulsed" if found["high_rise"] else f"soft skipped, diode {settings['diode']}"
                if soft.at(start) == 0:
                    kind = "soft, level falls in its first cycle"
                soft_cases[kind] += 1
                continue
            if soft.at(start - 2) == 1:
                soft_cases["normal, level fell in the cycle before"] += 1
            if soft.at(start - 1 - stop + start):
                soft_cases["normal after a soft period"] += 1
            if soft.at(stop - 1) and not soft.at(stop - 2):
                soft_cases["normal before a soft period"] += 1

            # Low from the first count once the last fall is DEAD behind and the rise is not near
            before = edges(phase, start - 2 * (stop - start), start - 1)
            rise_near = found["high_rise"] and found["high_rise"][0] <= start + settings["dead"] + 1
            if before["high_fall"] and not outputs[phase].at(start - 1)[0] and not rise_near and \
                    not settings["diode"] and before["high_fall"][-1] <= start - settings["dead"]:
                check.ok(outputs[phase].at(start) == (0, 1, 1),
                         f"{label}: {outputs[phase].at(start)} in the first cycle of a normal period, expected low")
            if found["high_fall"]:
                fall = found["high_fall"][0]
                low_on = [c for c in edges(phase, fall, stop + 80)["low_rise"]]
                check.ok(bool(low_on) and low_on[0] == fall + settings["dead"],
                         f"{label}: low side on at {low_on[:1]} after the fall at {fall}, dead time "
                         f"{settings['dead']}")
                soft_cases["normal pulsed"] += 1
            elif not found["high_rise"]:
                level = outputs[phase].at(start + settings["dead"] + 1)
                expected_level = (0, 0, 1) if settings["diode"] else (0, 1, 1)
                check.ok(level == expected_level, f"{label}: skipped normal period at {level}, expected "
                         f"{expected_level}")
    # The crowbar in a rising soft start drives low
    for cycle, _, state, prot in log["Y"]:
        if prot == PROT_CROWBAR and soft.at(cycle):
            soft_cases["crowbar"] += 1
            for phase in range(phases):
                if outputs[phase].at(cycle - 1)[2]:
                    settle = cycle + cfg.at(cycle)["dead"] + 2
                    check.ok(outputs[phase].at(settle) == (0, 1, 1),
                             f"@{cycle} crowbar in soft start: phase {phase} at {outputs[phase].at(settle)}")
    print("soft start cases: " + ", ".join(f"{name} {count}" for name, count in sorted(soft_cases.items())))
    for name in ("soft pulsed", "soft skipped, diode 0", "soft skipped, diode 1", "soft, level falls in its first cycle",
                 "normal, level fell in the cycle before", "normal pulsed", "normal after a soft period",
                 "normal before a soft period", "crowbar"):
        check.ok(soft_cases[name] > 0, f"soft start case '{name}' never seen")

    # Light-load count, period by period from each start of a phase. The count starts at
    # (bitrev4(p) * MIN_ON) >> 4 and the dither index at 0. Where the on-time or a trim changes
    # near a decision, every value that may have been taken is tried, and the pulse seen keeps the
    # counts that agree with it.
    stops = [[] for _ in range(phases)]
    doubts = []
    for cycle, phase, state, _ in log["Q"]:
        if state not in (PHASE_ACTIVE, PHASE_SHED):
            stops[phase].append(cycle)
    for cycle, phase, value in log["Z"]:
        if value:
            stops[phase].append(cycle)
    for cycle, _, state, prot in log["Y"]:
        if state == RAIL_OFF:
            for phase in range(phases):
                stops[phase].append(cycle)
        elif state == RAIL_FAULT or prot != PROT_NORMAL:
            doubts.append(cycle)
    for cycles in stops:
        cycles.sort()
    rail_ontime = Timeline(0)
    for cycle, _, value, _ in log["U"]:
        rail_ontime.add(cycle, value)
    period_commits = []
    last_period = None
    for cycle, _, commit, period, *_ in log["K"]:
        if commit and last_period is not None and period != last_period:
            period_commits.append(cycle)
        last_period = period

    def values_over(timeline, first, last):
        return {timeline.at(first)} | {value for _, value in timeline.changes(first + 1, last)}

    def decide(count, width, min_on, skip):
        """Pulse or not, the count after the period, and whether the band and the hold acted."""
        if width == 0 or width < skip:
            return False, count, False, False
        if width >= min_on:
            return True, count, False, False
        total = count + width
        if total >= min_on:
            return True, min(total - min_on, min_on - 1), True, total - min_on > min_on - 1
        return False, total, True, False

    steady = ((RAIL_SOFT_START, PROT_NORMAL), (RAIL_RUN, PROT_NORMAL))
    light = defaultdict(int)
    band_settings = set()
    window = 2 * PIPELINE + 1
    for phase in range(phases):
        periods = starts[phase]
        counts = None
        first_band = False
        k = 0
        for index, (start, _) in enumerate(periods):
            previous = periods[index - 1][0] if index else None
            # A stop anywhere in the previous period, its first count included, makes this start
            # fresh. A stop at this start only cuts the period that it begins.
            if previous is None or between(stops[phase], previous, start - 1):
                counts = None
                if rail.at(start - 1) in steady:
                    initial = (bitrev4(phase) * cfg.at(start - 1)["min_on"]) >> 4
                    counts = {initial}
                    first_band = initial != 0
                    k = 0
            else:
                k += 1
                if between(doubts, previous, start):
                    counts = None
            if counts is None or index + 1 >= len(periods):
                continue
            stop, skipped = periods[index + 1]
            if between(stops[phase], start, stop):
                continue
            if between(doubts, start - 1, stop) or rail.at(start - 1) not in steady:
                counts = None
                continue
            label = f"phase {phase} period at {start} ({segment(start)})"

            # On-time, trim and settings that the decision may take. A period that takes a new P
            # decides again in its first counts, and the one that starts at the boundary of the
            # commit takes only the on-time of the new P.
            new_period = [c for c in period_commits if previous is not None and previous < c <= start]
            if new_period:
                first = start if new_period[-1] == start else start - window
                last = start + 1 + 2 * PIPELINE
                settings = [cfg.at(start - 1)] + [value for _, value in cfg.changes(start, last)]
            else:
                first, last = start - window, start - 1
                settings = [cfg.at(start - 1)]
            commands = {max(0, min(t + s, ONTIME_MAX)) for t in values_over(rail_ontime, first, last)
                        for s in values_over(trims[phase], first, last)}
            widths_now = {(x >> 4) + int(bitrev4(k) < (x & 15)) for x in commands}

            pulse = bool(edges(phase, start, stop - 1)["high_rise"])
            check.ok(bool(skipped) == (not pulse), f"{label}: skipped flag {skipped} with "
                     f"{'a' if pulse else 'no'} pulse")
            predicted = set()
            survivors = set()
            band = set()
            held = set()
            for count in counts:
                for width in widths_now:
                    for setting in settings:
                        result = decide(count, width, setting["min_on"], setting["skip"])
                        predicted.add(result[0])
                        if result[0] == pulse:
                            survivors.add(result[1])
                            band.add(result[2])
                            held.add(result[3])
            if not check.ok(bool(survivors), f"{label}: {'pulse' if pulse else 'no pulse'}, but light-load "
                            f"count {sorted(counts)[:6]} with widths {sorted(widths_now)} at MIN_ON "
                            f"{sorted({s['min_on'] for s in settings})}, SKIP {sorted({s['skip'] for s in settings})} "
                            f"and k {k} gives {'a pulse' if True in predicted else 'none'}"):
                counts = set(range(256))
                first_band = False
                continue
            exact = len(predicted) == 1
            if band == {True} and exact:
                light["band pulse" if pulse else "band skip"] += 1
                band_settings.add(tuple(sorted((s["min_on"], s["skip"]) for s in settings)))
                # A start value that gives another decision than a count of 0 would
                if first_band and len(counts) == 1:
                    from_zero = {decide(0, width, s["min_on"], s["skip"])[0] for width in widths_now for s in settings}
                    if from_zero != predicted:
                        light["start value that decides"] += 1
                if held == {True}:
                    light["count held at MIN_ON - 1"] += 1
                if new_period:
                    light["new P in the band"] += 1
                    if new_period[-1] == start:
                        light["new P at its boundary in the band"] += 1
            if band == {True}:
                first_band = False
            counts = survivors
    print("light-load decisions: " + ", ".join(f"{name} {count}" for name, count in sorted(light.items())) +
          f", MIN_ON and SKIP pairs {len(band_settings)}")
    for name in ("band pulse", "band skip", "start value that decides", "count held at MIN_ON - 1", "new P in the band",
                 "new P at its boundary in the band"):
        check.ok(light[name] > 0, f"light-load case '{name}' never decided exactly")
    check.ok(len(band_settings) >= 3, f"light-load band reached at {len(band_settings)} MIN_ON and SKIP "
             f"settings, expected at least 3")

    # Sink periods. A period decided with the rail descending and not rising is a sink period. One
    # without a pulse drives low from its first count (or DEAD after a fall late in the period
    # before) to h and is off from h, for a phase that has not pulsed yet or with DIODE_EMU set,
    # and otherwise it holds low. Periods next to a change of the level are checked for their mode.
    sink_cases = defaultdict(int)
    if not log["D"]:
        check.ok(False, "no descending level in the log")
    for phase in range(phases):
        periods = starts[phase]
        for index in range(len(periods) - 1):
            start, _ = periods[index]
            stop, _ = periods[index + 1]
            levels = [descending.at(start - 2), descending.at(start - 1)] + \
                [value for _, value in descending.changes(start - 1, stop - 1)]
            if not any(levels):
                continue
            if rail.at(start - 1) not in steady or any(value not in steady for _, value in rail.changes(start, stop)):
                continue
            if states[phase].at(start - 1)[0] != PHASE_ACTIVE or \
                    any(value[0] != PHASE_ACTIVE for _, value in states[phase].changes(start, stop)):
                continue
            if isolation[phase].at(start) or isolation[phase].changes(start, stop):
                continue
            if any(start - 2 <= c <= stop for c in commits) or between(stops[phase], start, stop):
                continue
            settings = cfg.at(start - 1)
            dead = settings["dead"]
            diode = settings["diode"]
            label = f"phase {phase} period at {start} ({segment(start)})"
            found = edges(phase, start, stop - 1)
            pulsed = pulsed_before(phase, start)
            half = (stop - start) >> 1
            shown = [outputs[phase].at(start)] + [value for _, value in outputs[phase].changes(start, stop - 1)]
            sink = sink_decided(start)
            if descending.at(start - 2) != descending.at(start - 1):
                sink_cases[f"level {'rose' if descending.at(start - 1) else 'fell'} in the deciding cycle"] += 1
            if descending.at(start) != descending.at(start - 1):
                sink_cases[f"level {'rose' if descending.at(start) else 'fell'} in the first count"] += 1

            if soft.at(start - 1):
                check.ok(not any(value[1] for value in shown),
                         f"{label}: low side driven in a soft-start period with the rail also descending")
                sink_cases["rising and descending"] += 1
                continue
            if found["high_rise"]:
                if sink:
                    sink_cases["sink pulsed"] += 1
                continue

            # Normal period without a pulse
            if not sink:
                if not pulsed:
                    check.ok(not any(value[1] for value in shown),
                             f"{label}: low side in a normal period before the first pulse")
                    sink_cases["normal skipped before the first pulse"] += 1
                else:
                    settle = start + dead + 2
                    expected = (0, 0, 1) if diode else (0, 1, 1)
                    level = outputs[phase].at(settle)
                    moves = outputs[phase].changes(settle + 1, stop - 1)
                    check.ok(level == expected and not moves, f"{label}: normal skipped period at {level} with "
                             f"changes {moves[:3]}, expected {expected}")
                    sink_cases["normal skipped after a pulse"] += 1
                continue

            # Sink period without a pulse
            command = max(0, min(rail_ontime.at(start - 1) + trims[phase].at(start - 1), ONTIME_MAX))
            if command >> 4 < settings["skip"]:
                sink_cases["sink skipped below SKIP"] += 1
            elif command >> 4 < settings["min_on"]:
                sink_cases["sink skipped by the light-load count"] += 1
            falls = edges(phase, start - (stop - start), start + half - 1)["high_fall"]
            switch_on = max(start, falls[-1] + dead) if falls else start
            if switch_on > start:
                sink_cases["sink skipped after a fall in its first counts"] += 1
                early = [value for value in [outputs[phase].at(start)] + [v for _, v in
                         outputs[phase].changes(start + 1, switch_on - 1)] if value[1]]
                check.ok(not early, f"{label}: low side on before DEAD after the fall at {falls[-1]}")
            if pulsed and not diode:
                level = outputs[phase].at(switch_on)
                moves = outputs[phase].changes(switch_on + 1, stop - 1)
                check.ok(level == (0, 1, 1) and not moves, f"{label}: sink period without a pulse after a pulse, "
                         f"{level} at {switch_on} with changes {moves[:3]}, expected low to the period end")
                sink_cases["sink skipped after a pulse, diode 0"] += 1
                continue
            level = outputs[phase].at(switch_on)
            moves = outputs[phase].changes(switch_on + 1, start + half - 1)
            check.ok(level == (0, 1, 1) and not moves, f"{label}: sink period without a pulse, {level} at {switch_on} "
                     f"with changes {moves[:3]} before h at {start + half}, expected low")
            level = outputs[phase].at(start + half)
            moves = outputs[phase].changes(start + half + 1, stop - 1)
            check.ok(level == (0, 0, 1) and not moves, f"{label}: sink period without a pulse, {level} at h "
                     f"({start + half}) with changes {moves[:3]}, expected off to the period end")
            sink_cases[f"sink skipped {'after a pulse' if pulsed else 'before the first pulse'}, diode {diode}"] += 1
    print("sink cases: " + ", ".join(f"{name} {count}" for name, count in sorted(sink_cases.items())))
    for name in ("sink skipped before the first pulse, diode 0", "sink skipped before the first pulse, diode 1",
                 "sink skipped after a pulse, diode 0", "sink skipped after a pulse, diode 1", "sink pulsed",
                 "sink skipped below SKIP", "sink skipped by the light-load count", "rising and descending",
                 "level rose in the deciding cycle", "level fell in the deciding cycle", "level rose in the first count",
                 "level fell in the first count", "normal skipped before the first pulse", "normal skipped after a pulse"):
        check.ok(sink_cases[name] > 0, f"sink case '{name}' never seen")

    if not log["O"]:
        check.ok(False, "no output activity in the log")
    print("pulses checked: " + ", ".join(f"{name} {count}" for name, count in pulses_checked.items()))
    for _, name in markers[:-1]:
        check.ok(pulses_checked[name] > 0 or name == "priority", f"segment {name}: no pulse could be checked")
    print(f"{check.passed} passed, {check.failed} failed")
    return 1 if check.failed else 0


if __name__ == "__main__":
    sys.exit(main())
