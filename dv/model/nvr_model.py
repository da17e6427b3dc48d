"""Neckar-VR transaction-level reference model."""

import heapq
from collections import deque
from dataclasses import dataclass, field

import numpy as np

# Build and formats
MAX_RAILS = 2
MAX_PHASES = 12
VCODE_MAX = 4095
RAIL_CUR_W = 20
COEF_W = 24
NUM_COEFS = 7
NORM_W = 24
ERR_SHIFT = 8
DUTY_SHIFT = 14
VIN_GAIN_FRAC = 12

# VIN_GAIN outside 20 V to 4.5 V acts as 0, for the preset and for the low side
VIN_GAIN_MIN = 6711
VIN_GAIN_MAX = 29826
LATENCY_LIMIT = 40
SENSE_CYCLES = 4
PERIOD_MIN = 300
PERIOD_MAX = 1500

# Sample hold, with the three normalization stages
BUSY_OWN_SLOT = 16
BUSY_OTHER_SLOT = 15
TRACE_OWN_SLOT = 15
TRACE_OTHER_SLOT = 14
DROOP_SETTLE = 4

# Normalization gain by driving count, round(4096 * 12 / N)
GAIN_TABLE = (49152, 24576, 16384, 12288, 9830, 8192, 7022, 6144, 5461, 4915, 4468, 4096)
GAIN_ONE = 4096

# Duty average A, a duty times 1024 with a time constant of 256 outputs, and its level A << 4.
# Only a run sample within 16 codes of the target sets the record of a load.
AVERAGE_FRAC = 10
AVERAGE_SHIFT = 8
LEVEL_SHIFT = 4
RECORD_ERROR = 16

# Current path
ICODE_MAX = 1023
IADC_INTERVAL_MAX = 16
RAIL_CURRENT_DELAY = 4
DEAD_ISOLATION_DELAY = 3
LONE_AVERAGE_DELAY = 21

# The stage enable is registered from the phase state of the cycle before, so at an isolation it
# falls one cycle after the PWM stops
ENABLE_LAG = 1

# The specification does not say when a period average becomes the latest one. The design
# description puts it 4 to 19 cycles after capture_valid, so an average whose peak was strobed
# 4 to 21 cycles before a boundary or a read may or may not be in it, and we accept both.
AVERAGE_EARLIEST = 4
AVERAGE_LATEST = 21

# Telemetry moves 3 cycles after the rail current, which arrives a few cycles after its boundary
TELEM_EARLIEST = 3
TELEM_LATEST = 8

# A phase whose periods the model cannot place may have had a skipped period once it has not risen
# for this many periods
SKIP_GAP = 1.3

# Period placement. The model takes a period's length 16 cycles after its start, once every update
# whose offsets may act at that start has been seen. An update that the model places in cycle t
# moves the offsets seen at a period start somewhere from t - 2 to t + 14, because the model knows
# the update cycle only that closely and the offsets follow the phase states 5 cycles late.
LENGTH_DELAY = 16
OFFSET_EARLY = 2
OFFSET_LATE = 14

# A duty traced from 8 cycles before a period start to 2 after it may or may not give that period
# its width, because the specification does not give the delay from the duty to the modulators
ONTIME_EARLY = 8
ONTIME_LATE = 2

# The end of a wake, around the enable rise plus WAKE * 16 cycles
WAKE_EARLY = 3
WAKE_LATE = 2

BITREV4 = tuple(int(f"{k:04b}"[::-1], 2) for k in range(16))

# Filter states kept when several fit the traced duties
COMP_STATES_MAX = 64

# Rail and phase states
RAIL_OFF = 0
RAIL_SOFT_START = 1
RAIL_RUN = 2
RAIL_FAULT = 3
STATE_NAMES = ("off", "soft start", "run", "fault")

# Protection states
PROT_NORMAL = "normal"
PROT_CROWBAR = "crowbar"
PROT_HICCUP = "hiccup"
PROT_LATCHED = "latched"
HICCUP_UNIT = 1024

# A soft-start sample at or below this code releases the low side for the rest of the soft start
SOFT_DISCHARGED = 64

# The specification does not fix the cycle in which a raised rail fault, or the end of a hiccup,
# shows in the rail and protection states, so a change 1 or 2 cycles after its cause is accepted
# (Rail sequencing, Rail faults)
RESPONSE_EARLIEST = 1
RESPONSE_LATEST = 2

# A fault clear of a latched rail has no stated latency, so its soft start may begin 1 to 4 cycles
# after the write (Rail sequencing, Rail faults)
CLEAR_EARLIEST = 1
CLEAR_LATEST = 4

# Fault codes
FAULT_STAGE = 1
FAULT_DEAD = 2
FAULT_IADC_TIMEOUT = 3
FAULT_OV = 4
FAULT_UV = 5
FAULT_VADC_TIMEOUT = 6
FAULT_NO_PHASE = 7
FAULT_RETRY_LIMIT = 8

# Global registers
REG_ID = 0x000
REG_BUILD = 0x004
REG_IRQ_STATUS = 0x008
REG_IRQ_MASK = 0x00C
REG_PHASE_ASSIGN = 0x010
REG_PHASE_RAIL = 0x014
REG_PHASE_ISO = 0x018
REG_IADC_CFG = 0x01C
REG_DEAD_CFG = 0x020
REG_FAULT_LOG = 0x024
REG_FAULT_LOG_STATUS = 0x028
REG_TIME = 0x02C
ID_VALUE = 0x4E565200
VERSION_VALUE = 0x0100

RAIL_BASE = 0x100
RAIL_STRIDE = 0x100
COEF_BASE = 0x400
COEF_RAIL_STRIDE = 0x80
COEF_BANK_STRIDE = 0x40
PHASE_BASE = 0x800
PHASE_STRIDE = 0x20

# Per-rail registers: offset -> (name, access, writable mask, reset)
RAIL_REGS = {
    0x00: ("CTRL", "CTRL", 0x00000003, 0),
    0x04: ("STATUS", "RO", 0, 0),
    0x08: ("PERIOD", "S", 0x000007FF, 600),
    0x0C: ("VTARGET", "S", 0x00000FFF, 0),
    0x10: ("SLEW", "S", 0x0000FFFF, 0),
    0x14: ("DROOP", "S", 0x0000FFFF, 0),
    0x18: ("DUTY_LIMIT", "S", 0xFFFFFFFF, 0xE0000000),
    0x1C: ("BOOST", "S", 0x010F0FFF, 0),
    0x20: ("OV", "S", 0x0FFF0FFF, 0x00000FFF),
    0x24: ("UV", "S", 0x00FF0FFF, 0),
    0x28: ("PWM_TIMING", "S", 0xFF3FFFFF, 0x04081010),
    0x2C: ("PWM_MODE", "S", 0x00000001, 0),
    0x30: ("PHASE_CTRL", "S", 0x01FFFFFF, 0x000404C1),
    0x34: ("PHASE_LEVEL", "S", 0xFFFFFFFF, 0),
    0x38: ("SHARE", "S", 0x3FFFFFFF, 0),
    0x3C: ("BANK", "S", 0x00000001, 0),
    0x40: ("VTRIM", "S", 0xFFFF0FFF, 0x40000000),
    0x44: ("VADC_TIMEOUT", "RW", 0x00000FFF, 0x80),
    0x48: ("HICCUP", "RW", 0x000FFFFF, 0x40),
    0x4C: ("TELEM_CFG", "RW", 0x0000000F, 4),
    0x50: ("TELEM_V", "RO", 0, 0),
    0x54: ("TELEM_I", "RO", 0, 0),
    0x58: ("SLEW_VALUE", "RO", 0, 0),
    0x5C: ("OVERRUN", "RO", 0, 0),
    0x60: ("FAULT_STATUS", "RO", 0, 0),
    0x64: ("WINDOW", "RO", 0, 0x00000FFF),
    0x68: ("FAST_ADD", "S", 0x00FF0FFF, 0),
    0x6C: ("FEEDFORWARD", "S", 0x0000FFFF, 0),
}

PHASE_REGS = {
    0x00: ("ITRIM", "RW", 0xFFFF03FF, 0x10000000),
    0x04: ("OC_LIMIT", "RW", 0x000003FF, 0x3FF),
    0x08: ("WEIGHT", "RW", 0x0000FFFF, 0x4000),
    0x0C: ("PH_STATUS", "RO", 0, 0),
    0x10: ("CURRENT", "RO", 0, 0),
    0x14: ("OC_COUNT", "RO", 0, 0),
    0x18: ("TRIM", "RO", 0, 0),
}


def sat(value, bits):
    """Saturate to a signed range of the given width."""
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value))


def round20(value):
    return sat((value + (1 << 19)) >> 20, 32)


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def trim_voltage(raw, voffset, vgain):
    return min(max(((raw - voffset) * vgain + 8192) >> 14, 0), VCODE_MAX)


def droop_codes(r_ll, rail_current):
    return min((r_ll * max(rail_current, 0)) >> 16, VCODE_MAX)


def gain_of(count):
    """G(N), with N = 0 taken as 1."""
    return GAIN_TABLE[min(max(count, 1), MAX_PHASES) - 1]


def normalize(error, count):
    """Error scaled by the driving count with 8 fraction bits, e' = sat24((e * G(N) + 8) >>> 4)."""
    return sat((error * gain_of(count) + 8) >> 4, NORM_W)


def ratio_of(before, count):
    """r = round(4096 * N'_before / N'), with N' = max(N, 1)."""
    before = min(max(before, 1), MAX_PHASES)
    count = min(max(count, 1), MAX_PHASES)
    return (2 * GAIN_ONE * before + count) // (2 * count)


def rescale_error(value, ratio):
    return sat((value * ratio + 2048) >> 12, NORM_W)


def rescale_output(value, level, ratio):
    return sat(level + (((value - level) * ratio + 2048) >> 12), 32)


def current_average(valley, peak, zero, gain):
    return ((valley + peak - 2 * zero) * gain + 4096) >> 13


def ontime_of(duty, period):
    return (duty * period) >> 12


def legal_gain(field):
    return field if VIN_GAIN_MIN <= field <= VIN_GAIN_MAX else 0


def preset_duty(value, field, cfg):
    """d0 = min(max((v * VIN_GAIN) >> 12, DMIN), DMAX)"""
    return min(max((value * legal_gain(field)) >> VIN_GAIN_FRAC, cfg.dmin), cfg.dmax)


def rescale_level(setpoint, field, average):
    """R = ((max(T - D, 0) * VIN_GAIN) >> 12) << 14, or A << 4 while VIN_GAIN is not legal."""
    if legal_gain(field):
        return ((max(setpoint, 0) * field) >> VIN_GAIN_FRAC) << DUTY_SHIFT
    return average << LEVEL_SHIFT


def counts_for_average(output, boost, cfg):
    """A duty counts for the average when the limits are not crossed, lo <= u <= hi and b = 0."""
    low, high = cfg.dmin << DUTY_SHIFT, cfg.dmax << DUTY_SHIFT
    return cfg.dmin <= cfg.dmax and low <= output <= high and boost == 0


def light_load_step(counts, ontimes, skip, min_on, pulsed=None):
    """The (k, a) pairs after one period from those before it, for every on-time the period may
    have taken and with its pulse as seen (None when the trace cannot tell). Sharing is off, so
    the width comes from the on-time and the dither alone. Only a width in the light-load band is
    held to the pulse, and a width outside it leaves the count as it was. Also returns whether any
    width was in the band."""
    after = set()
    judged = False
    for k, count in counts:
        for ontime in ontimes:
            x = min(max(ontime, 0), 0x7FFF)
            width = (x >> 4) + (BITREV4[k] < (x & 15))
            count_after = count
            if width and skip <= width < min_on:
                judged = True
                total = count + width
                pulse = total >= min_on
                if pulsed is not None and pulse != pulsed:
                    continue
                count_after = min(total - min_on, min_on - 1) if pulse else total
            after.add(((k + 1) & 15, count_after))
    return after, judged


def every_count(min_on):
    """Every (k, a) pair, for a phase whose earlier periods the model did not follow."""
    return {(k, count) for k in range(16) for count in range(max(min_on, 1))}


def strobe_mask(strb):
    mask = 0
    for byte in range(4):
        if (strb >> byte) & 1:
            mask |= 0xFF << (8 * byte)
    return mask


@dataclass
class CompConfig:
    """Settings of one rail that the compensator reads."""

    dmin: int = 0
    dmax: int = 0xE000
    boost_enable: int = 0
    boost_threshold: int = 0
    boost_shift: int = 0
    period: int = 600

    @classmethod
    def from_regs(cls, regs):
        limit = regs["DUTY_LIMIT"]
        boost = regs["BOOST"]
        return cls(
            dmin=limit & 0xFFFF,
            dmax=(limit >> 16) & 0xFFFF,
            boost_enable=(boost >> 24) & 1,
            boost_threshold=boost & 0xFFF,
            boost_shift=(boost >> 16) & 0xF,
            period=regs["PERIOD"],
        )


@dataclass
class CompResult:
    """One output. history is y[n] as it enters, before a rescale, next_errors and next_outputs
    are the history that the next output reads, and learning says whether the duty moved A."""

    error: int
    normalized: int
    output_error: int
    partial: int
    output: int
    history: int
    boost: int
    duty: int
    ontime: int
    changed: bool = False
    frozen: bool = False
    pinned: bool = False
    pinning: bool = False
    ratio: int = GAIN_ONE
    level: int = 0
    next_errors: tuple = ()
    next_outputs: tuple = ()
    learning: bool = False


class CompensatorRail:
    """Bit-exact filter state of one rail."""

    def __init__(self):
        self.clear()

    def clear(self):
        self.errors = [0, 0, 0]
        self.outputs = [0, 0, 0]
        self.preset_sum = None
        self.last_count = None
        self.average = 0
        self.learned = False
        self.pinning = False

    def copy(self):
        other = CompensatorRail()
        other.errors = list(self.errors)
        other.outputs = list(self.outputs)
        other.preset_sum = self.preset_sum
        other.last_count = self.last_count
        other.average = self.average
        other.learned = self.learned
        other.pinning = self.pinning
        return other

    def key(self):
        """Everything that decides later outputs, for telling candidate states apart."""
        return (tuple(self.errors), tuple(self.outputs), self.preset_sum, self.last_count, self.average,
                self.learned, self.pinning)

    def preset(self, duty):
        """Soft-start preset: the next output's partial sum is Y0 itself, every y of the history
        is Y0 with the errors at 0, and the duty average starts at d0."""
        start = duty << DUTY_SHIFT
        self.errors = [0, 0, 0]
        self.outputs = [start, start, start]
        self.preset_sum = start
        self.average = duty << AVERAGE_FRAC
        self.learned = False
        self.pinning = False

    def partial(self, coefs):
        b0, b1, b2, b3, a1, a2, a3 = coefs
        e1, e2, e3 = self.errors
        y1, y2, y3 = self.outputs
        total = 0
        for coef, operand in (
            (b1, e1 << ERR_SHIFT),
            (b2, e2 << ERR_SHIFT),
            (b3, e3 << ERR_SHIFT),
            (a2, y2),
            (a3, y3),
            (a1, y1),
        ):
            total = sat(total + round20(coef * operand), 32)
        return total

    def step(self, error, coefs, cfg, count=MAX_PHASES, soft_start=False, setpoint=0, vin_gain=0, valley=0):
        """Run one sample with the seven coefficients of its output and what was latched with it:
        the driving count, whether it was handed over in soft start, T - D, VIN_GAIN and V."""
        error = sat(error, 16)
        count = min(max(count, 1), MAX_PHASES)
        scaled = normalize(error, count)

        # Change of gain, against the last update that started
        changed = self.last_count is not None and gain_of(count) != gain_of(self.last_count)
        output_error = normalize(error, self.last_count) if changed else scaled

        # The three rounded a-products of Y0 can sum to Y0 - 1, so output 0 takes Y0 as it is
        if self.preset_sum is not None:
            partial = self.preset_sum
            self.preset_sum = None
        else:
            partial = self.partial(coefs)
        output = sat(partial + round20(coefs[0] * (output_error << ERR_SHIFT)), 32)

        # History
        floor = cfg.dmin << DUTY_SHIFT
        ceiling = cfg.dmax << DUTY_SHIFT
        frozen = False
        pinned = False
        crossed = cfg.dmin > cfg.dmax
        if crossed:
            history = ceiling
        elif output > ceiling and output_error > 0 and (soft_start or self.pinning):
            pinned = True
            history = ceiling
        elif (output < floor and output_error < 0) or (output > ceiling and output_error > 0):
            frozen = True
            history = partial
        else:
            history = output

        boost = 0
        if cfg.boost_enable and abs(error) > cfg.boost_threshold:
            boost = (abs(error) - cfg.boost_threshold) << cfg.boost_shift
            boost = boost if error > 0 else -boost
        clamped = min(max(output, floor), ceiling)
        duty = min(max((clamped >> DUTY_SHIFT) + boost, cfg.dmin), cfg.dmax)

        self.errors = [0 if frozen else scaled] + self.errors[:2]
        self.outputs = [history] + self.outputs[:2]

        # Rescale, with A after the duty of the output before
        ratio = GAIN_ONE
        level = rescale_level(setpoint, vin_gain, self.average)
        if changed:
            ratio = ratio_of(self.last_count, count)
            self.errors[1:] = [rescale_error(value, ratio) for value in self.errors[1:]]
            self.outputs = [rescale_output(value, level, ratio) for value in self.outputs]

        # Only the filter's own answer counts, within the limits and without boost. Once a load
        # is on record, a run sample needs V to move A.
        counts = counts_for_average(output, boost, cfg)
        learning = counts and (soft_start or valley or not self.learned)
        if learning:
            self.average += ((duty << AVERAGE_FRAC) - self.average) >> AVERAGE_SHIFT
        if counts and valley and not soft_start and abs(error) <= RECORD_ERROR:
            self.learned = True
        self.last_count = count

        # Crossed limits enter hi with the error as a pin does, so they start pinning too. Only an
        # output with f <= 0 and u <= hi ends it, so a sample read at the target in the middle of
        # an excursion does not leave the next output to freeze.
        starts = pinned or (crossed and output_error > 0)
        self.pinning = (self.pinning or starts) and (output_error > 0 or output > ceiling)
        return CompResult(error, scaled, output_error, partial, output, history, boost, duty,
                          ontime_of(duty, cfg.period), changed, frozen, pinned, self.pinning, ratio, level,
                          tuple(self.errors), tuple(self.outputs), learning)


def slew_step(target, committed, rate, steps=1):
    """The 12.16 slewed target after some cycles of slewing, one by default."""
    goal = committed << 16
    if rate == 0:
        return goal
    if target < goal:
        return min(target + rate * steps, goal)
    return max(target - rate * steps, goal)


# Trace replay

NEVER = 1 << 62


@dataclass
class Check:
    passed: int = 0
    failed: int = 0
    messages: list = field(default_factory=list)
    notes: list = field(default_factory=list)

    def ok(self, condition, message):
        if condition:
            self.passed += 1
        else:
            self.failed += 1
            self.messages.append(message)
        return condition

    def note(self, message):
        self.notes.append(message)


@dataclass
class Sample:
    raw_cycle: int
    entry: int
    start: int
    value: int
    target: int
    droops: list
    counts: list
    banks: list
    config: CompConfig
    traced_at: int = 0
    vin_gain: int = 0
    first: bool = False
    replaced: bool = False
    optional: bool = False
    ends_swap: bool = False
    soft_start: bool = False
    valley_flags: list = field(default_factory=lambda: [0])


class Timeline:
    """A value whose changes are known only to lie within a window of cycles."""

    def __init__(self, value=0):
        self.base = (value, value)
        self.changes = []

    def set(self, earliest, latest, low, high=None):
        high = low if high is None else high
        self.changes.append((earliest, latest, low, high))
        if len(self.changes) > 12:
            self.base = self.changes.pop(0)[2:]

    def clear(self, value=0):
        self.base = (value, value)
        self.changes = []

    def at(self, cycle):
        low, high = self.base
        for earliest, latest, new_low, new_high in self.changes:
            if latest <= cycle:
                low, high = new_low, new_high
            elif earliest <= cycle:
                low, high = min(low, new_low), max(high, new_high)
        return low, high

    def last(self):
        return self.changes[-1][2:] if self.changes else self.base


class Members(dict):
    """Phase states of one rail, with the cycle each phase last changed state and the history of
    the slotted (waking and active) phases."""

    def __init__(self, clock):
        super().__init__()
        self.clock = clock
        self.changed = {}
        self.layouts = [(-NEVER, ())]

    def __setitem__(self, phase, state):
        if self.get(phase) != state:
            self.changed[phase] = self.clock()
        super().__setitem__(phase, state)
        self.record()

    def __delitem__(self, phase):
        self.changed[phase] = self.clock()
        super().__delitem__(phase)
        self.record()

    def pop(self, phase, *default):
        if phase in self:
            self.changed[phase] = self.clock()
        value = super().pop(phase, *default)
        self.record()
        return value

    def clear(self):
        for phase in self:
            self.changed[phase] = self.clock()
        super().clear()
        self.record()

    def record(self):
        """Changes in one cycle count as one, the last of them."""
        slotted = tuple(sorted(p for p, state in self.items() if state in ("waking", "active")))
        now = self.clock()
        if slotted == self.layouts[-1][1]:
            return
        if self.layouts[-1][0] == now and len(self.layouts) > 1:
            self.layouts.pop()
            if slotted == self.layouts[-1][1]:
                return
        self.layouts.append((now, slotted))
        del self.layouts[:-16]


class PeriodClock:
    """The periods of one running phase, placed by the Interleaving rule from its first period or
    from a pulse centred in its slot, and the (k, a) pairs of dither index and light-load count
    that every decision so far allows (None while unknown)."""

    def __init__(self, rail, since, start=None, length=None, counts=None):
        self.rail = rail
        self.since = since
        self.start = start
        self.length = length
        self.pulsed = False
        self.rise = None
        self.ends = []
        self.counts = counts


class PhaseTrack:
    """What the model knows of one phase from its PWM edges and current samples."""

    def __init__(self):
        self.samples = deque(maxlen=256)
        self.last_strobe = None
        self.high = 0
        self.low = 0
        self.enable = 0
        self.enable_rise = None
        self.enable_fall = None
        self.rise = None
        self.fall = None
        self.low_fall = None
        self.waiting = []
        self.valleys = {}
        self.average = Timeline(0)
        self.flag = Timeline(0)
        self.skip_open = False
        self.skip_end = -NEVER
        self.run = None
        self.dead_open = -1
        self.periods = deque(maxlen=4)
        self.active_from = None
        self.cut = False
        self.oc_hold = None
        self.cause = 0
        self.isolated_at = None
        self.clock = None

    def latest(self, cycle):
        """Latest sample strobed up to and including a cycle."""
        for strobe, code, zero in reversed(self.samples):
            if strobe <= cycle:
                return code, zero
        return None


class RailModel:
    """State of one rail as seen by the trace replay."""

    def __init__(self, clock=lambda: 0):
        self.shadow = {spec[0]: spec[3] for spec in RAIL_REGS.values() if spec[1] == "S"}
        self.active = dict(self.shadow)
        self.initial_active = dict(self.active)
        self.direct = {"CTRL": 0, "VADC_TIMEOUT": 0x80, "HICCUP": 0x40, "TELEM_CFG": 4}
        self.coef = [[0] * NUM_COEFS, [0] * NUM_COEFS]
        self.commit_request = None
        self.moved_from = None
        self.commits = []
        self.state = RAIL_OFF
        self.state_cycle = 0
        self.run_cycle = None

        # Sequencing and protection, predicted from the ports
        self.prot = PROT_NORMAL
        self.state_log = []
        self.status_logs = {"prot": [], "code": [], "restarts": []}
        self.token = 0
        self.slew_loaded = None
        self.fault_cycle = None
        self.restarts = 0
        self.outstanding = deque()
        self.answered = set()
        self.request_token = 0
        self.period_change = None
        self.predicted_states = []
        self.predicted_commits = []
        self.comps = [CompensatorRail()]
        self.droop = Timeline(0)
        self.valley_flag = Timeline(0)

        # V of every boundary that the compensator can use, as (boundary, low, high)
        self.valley_log = []
        self.next_banks = [0]
        self.free_at = -1000
        self.held = None
        self.pending = deque()
        self.overrun = 0
        self.swap = None
        self.last_commit = -1000
        self.slew = None
        self.released_from = None
        self.uv_run = 0
        self.window_ov = self.active["OV"] & 0xFFF
        self.window_uv = self.active["UV"] & 0xFFF
        self.window_wide = False
        self.crowbar = False
        self.duties = []
        self.trimmed = {}
        self.traced_current = {}
        self.soft_start_from = None
        self.off_from = None

        # Timebase
        self.period_start = None
        self.next_boundary = None
        self.last_boundary = None
        self.requests = []

        # Telemetry and phase count
        self.telem_current = Timeline(0)
        self.count = Timeline(0)
        self.driving = Timeline(0)
        self.fast_update = None
        self.members = Members(clock)
        self.above = (0, 0)
        self.below = (0, 0)
        self.hold_off = 0
        self.undecided = None

    def commit_pending(self, cycle):
        """COMMIT_PENDING in a cycle, high from the cycle after the request to the move."""
        if self.commit_request is not None and cycle > self.commit_request:
            return True
        return self.last_commit == cycle + 1 and self.moved_from is not None and self.moved_from < cycle

    def active_bank(self):
        return self.active["BANK"] & 1

    def cfg_at(self, cycle):
        regs = self.commits_before(cycle)
        return CompConfig.from_regs(regs)

    def commits_before(self, cycle):
        regs = self.initial_active
        for commit_cycle, values in self.commits:
            if commit_cycle <= cycle:
                regs = values
        return regs

    def bank_at(self, cycle):
        return self.commits_before(cycle)["BANK"] & 1

    def counted(self):
        return sorted(p for p, state in self.members.items() if state in ("waking", "active"))


class TraceModel:
    """Replays a trace of the top-level testbench and checks it against the specification."""

    def __init__(self, num_rails=2, num_phases=12, check=None):
        self.num_rails = num_rails
        self.num_phases = num_phases
        self.check = check or Check()
        self.reset(0)

    # State

    def reset(self, cycle):
        self.now = 0
        self.rails = [RailModel(lambda: self.now) for _ in range(self.num_rails)]
        self.global_regs = {
            REG_IRQ_MASK: 0,
            REG_PHASE_ASSIGN: (1 << self.num_phases) - 1,
            REG_PHASE_RAIL: 0,
            REG_IADC_CFG: 0x4000,
            REG_DEAD_CFG: 0,
        }
        self.phase_regs = [{off: spec[3] for off, spec in PHASE_REGS.items() if spec[1] == "RW"}
                           for _ in range(self.num_phases)]
        self.phases = [PhaseTrack() for _ in range(self.num_phases)]
        self.isolated = [False] * self.num_phases
        self.stage_fault = [0] * self.num_phases
        self.pwm = [(0, 0, 0)] * self.num_phases
        self.pwm_cycle = [0] * self.num_phases
        self.drive_end = [0] * self.num_phases
        self.expect_isolation = {}
        self.member_due = {}
        self.expected_records = []
        self.time_offset = None
        # Cycles count again from 0 after a reset
        self.reset_cycle = 0
        self.last_cycle = -1
        self.queue = []
        self.sequence = 0
        self.timeout_floor = -1
        self.trace_end = NEVER

    def later(self, cycle, action, *args, order=2):
        """Run an action once every trace line of the given cycle has been seen."""
        heapq.heappush(self.queue, (cycle, order, self.sequence, action, args))
        self.sequence += 1

    def decode(self, addr):
        """Return (kind, index, offset) or None for an unmapped address."""
        if addr & 3:
            return None
        if addr < RAIL_BASE:
            if addr <= REG_TIME:
                return ("global", 0, addr)
            return None
        if addr < COEF_BASE:
            rail = (addr - RAIL_BASE) // RAIL_STRIDE
            offset = (addr - RAIL_BASE) % RAIL_STRIDE
            if rail < self.num_rails and offset in RAIL_REGS:
                return ("rail", rail, offset)
            return None
        if addr < PHASE_BASE:
            rail = (addr - COEF_BASE) // COEF_RAIL_STRIDE
            bank = ((addr - COEF_BASE) % COEF_RAIL_STRIDE) // COEF_BANK_STRIDE
            index = ((addr - COEF_BASE) % COEF_BANK_STRIDE) // 4
            if rail < self.num_rails and index < NUM_COEFS:
                return ("coef", rail, (bank, index))
            return None
        phase = (addr - PHASE_BASE) // PHASE_STRIDE
        offset = (addr - PHASE_BASE) % PHASE_STRIDE
        if phase < self.num_phases and offset in PHASE_REGS:
            return ("phase", phase, offset)
        return None

    def healthy_assigned(self, rail_index, assign=None, rails=None):
        assign = self.global_regs[REG_PHASE_ASSIGN] if assign is None else assign
        rails = self.global_regs[REG_PHASE_RAIL] if rails is None else rails
        count = 0
        for phase in range(self.num_phases):
            on_rail = ((rails >> phase) & 1) == rail_index if self.num_rails > 1 else rail_index == 0
            if (assign >> phase) & 1 and on_rail and not self.isolated[phase]:
                count += 1
        return count

    def phase_rail(self, phase):
        if self.num_rails == 1:
            return 0
        return (self.global_regs[REG_PHASE_RAIL] >> phase) & 1

    # APB

    def coef_write_refusal(self, rail, bank, cycle):
        """Expected refusal of a coefficient write, and whether it is certain."""
        judged = cycle - 1
        if bank == rail.bank_at(judged):
            return True, True
        if rail.commit_pending(judged) and (rail.shadow["BANK"] & 1) != rail.bank_at(judged):
            return True, True
        if rail.last_commit == cycle:
            return False, True

        # The cycle in which SWAP_DONE rises again is not fixed (Coefficient banks)
        if rail.swap == "committed":
            running = rail.state in (RAIL_SOFT_START, RAIL_RUN)
            return running, cycle - rail.last_commit > 1
        if rail.swap == "started":
            return True, True
        if rail.swap is not None:
            return cycle < rail.swap, abs(cycle - rail.swap) > 1
        return False, abs(cycle - rail.last_commit) > 1

    def apb_write(self, cycle, addr, data, strb, err):
        where = self.decode(addr)
        mask = strobe_mask(strb)
        check = self.check
        if where is None:
            check.ok(err == 1, f"W @{cycle} addr 0x{addr:03x}: unmapped, expected PSLVERR, seen {err}")
            return
        kind, index, offset = where
        if kind == "global":
            self.global_write(cycle, offset, data, mask, err)
        elif kind == "rail":
            self.rail_write(cycle, self.rails[index], index, offset, data, mask, err)
        elif kind == "coef":
            rail = self.rails[index]
            bank, coef_index = offset
            refuse, certain = self.coef_write_refusal(rail, bank, cycle)
            if certain:
                check.ok(err == int(refuse),
                         f"W @{cycle} rail {index} bank {bank} coef {coef_index}: "
                         f"expected PSLVERR {int(refuse)}, seen {err}")
            if not err:
                old = rail.coef[bank][coef_index] & 0xFFFFFF
                new = ((old & ~mask) | (data & mask)) & 0xFFFFFF
                rail.coef[bank][coef_index] = to_signed(new, COEF_W)
        else:
            name, access, wmask, _ = PHASE_REGS[offset]
            if access == "RO":
                check.ok(err == 1, f"W @{cycle} phase {index} {name}: read-only, expected PSLVERR")
                return
            check.ok(err == 0, f"W @{cycle} phase {index} {name}: expected no PSLVERR, seen {err}")
            if not err:
                regs = self.phase_regs[index]
                regs[offset] = ((regs[offset] & ~mask) | (data & mask)) & wmask

    def global_write(self, cycle, offset, data, mask, err):
        check = self.check
        if offset in (REG_ID, REG_BUILD, REG_FAULT_LOG, REG_TIME) or (
                offset == REG_PHASE_RAIL and self.num_rails == 1):
            check.ok(err == 1, f"W @{cycle} global 0x{offset:03x}: read-only, expected PSLVERR, seen {err}")
            return
        if offset in (REG_PHASE_ASSIGN, REG_PHASE_RAIL):
            phase_mask = (1 << self.num_phases) - 1
            old_assign = self.global_regs[REG_PHASE_ASSIGN]
            old_rails = self.global_regs[REG_PHASE_RAIL]
            new = ((self.global_regs[offset] & ~mask) | (data & mask)) & phase_mask
            new_assign = new if offset == REG_PHASE_ASSIGN else old_assign
            new_rails = new if offset == REG_PHASE_RAIL else old_rails
            refuse = False
            unsure = False
            for phase in range(self.num_phases):
                was = ((old_assign >> phase) & 1, (old_rails >> phase) & 1)
                now = ((new_assign >> phase) & 1, (new_rails >> phase) & 1)
                if was == now:
                    continue
                touched = set()
                if was[0]:
                    touched.add(was[1])
                if now[0]:
                    touched.add(now[1])
                if not was[0] and not now[0]:
                    unsure = unsure or any(self.rails[r].state != RAIL_OFF for r in (was[1], now[1])
                                           if r < self.num_rails)
                for rail_index in touched:
                    if rail_index < self.num_rails and self.rails[rail_index].state != RAIL_OFF:
                        refuse = True
            if not unsure or refuse:
                check.ok(err == int(refuse), f"W @{cycle} map 0x{offset:03x} = 0x{data:x}: "
                         f"expected PSLVERR {int(refuse)}, seen {err}")
            if not err:
                self.global_regs[offset] = new
            return
        check.ok(err == 0, f"W @{cycle} global 0x{offset:03x}: expected no PSLVERR, seen {err}")
        if err:
            return
        if offset == REG_PHASE_ISO:
            for phase in range(self.num_phases):
                if (data & mask) >> phase & 1 and self.isolated[phase]:
                    if not self.stage_fault[phase] and not self.adc_silent(phase, cycle - 1):
                        self.isolated[phase] = False
                        self.expect_isolation.pop(phase, None)
        elif offset == REG_IRQ_MASK:
            self.global_regs[offset] = ((self.global_regs[offset] & ~mask) | (data & mask)) & 0xFFF
        elif offset == REG_IADC_CFG:
            self.global_regs[offset] = ((self.global_regs[offset] & ~mask) | (data & mask)) & 0xFF0F
            self.timeout_floor = -1
        elif offset == REG_DEAD_CFG:
            self.global_regs[offset] = ((self.global_regs[offset] & ~mask) | (data & mask)) & 0xFF03FF
            if not self.global_regs[offset] & 0x3FF:
                for track in self.phases:
                    track.run = None

    def rail_write(self, cycle, rail, index, offset, data, mask, err):
        name, access, wmask, _ = RAIL_REGS[offset]
        check = self.check
        label = f"W @{cycle} rail {index} {name}"
        if access == "RO":
            check.ok(err == 1, f"{label}: read-only, expected PSLVERR, seen {err}")
            return
        if access == "S":
            new = ((rail.shadow[name] & ~mask) | (data & mask)) & wmask
            refuse = rail.commit_pending(cycle - 1)
            if name == "PERIOD" and not (PERIOD_MIN <= new <= PERIOD_MAX):
                refuse = True
            check.ok(err == int(refuse), f"{label} 0x{data:x}: expected PSLVERR {int(refuse)}, seen {err}")
            if not err:
                rail.shadow[name] = new
            return
        if name == "CTRL":
            enable_before = rail.direct["CTRL"] & 1
            new = ((rail.direct["CTRL"] & ~mask) | (data & mask)) & wmask
            sets_enable = (new & 1) and not enable_before
            refuse = bool(sets_enable) and self.healthy_assigned(index) == 0
            if sets_enable and self.isolation_near(cycle):
                check.note(f"{label}: an isolation falls due around the write, refusal not judged")
            else:
                check.ok(err == int(refuse), f"{label} 0x{data:x}: expected PSLVERR {int(refuse)}, seen {err}")
            if err:
                return
            rail.direct["CTRL"] = new
            written = data & mask
            self.control_write(cycle, index, bool(enable_before), bool(new & 1), written >> 8 & 1,
                               written >> 9 & 1)
            return
        check.ok(err == 0, f"{label}: expected no PSLVERR, seen {err}")
        if not err:
            rail.direct[name] = ((rail.direct[name] & ~mask) | (data & mask)) & wmask

    def apb_read(self, cycle, addr, data, err):
        where = self.decode(addr)
        check = self.check
        if where is None:
            check.ok(err == 1 and data == 0, f"R @{cycle} addr 0x{addr:03x}: unmapped, expected PSLVERR "
                     f"and zero, seen err {err} data 0x{data:x}")
            return
        kind, index, offset = where
        if not check.ok(err == 0, f"R @{cycle} addr 0x{addr:03x}: expected no PSLVERR, seen {err}"):
            return
        expected = None
        if kind == "global":
            if offset == REG_ID:
                expected = ID_VALUE
            elif offset == REG_BUILD:
                expected = (VERSION_VALUE << 16) | (self.num_phases << 8) | self.num_rails
            elif offset in (REG_IRQ_MASK, REG_PHASE_ASSIGN, REG_PHASE_RAIL, REG_IADC_CFG, REG_DEAD_CFG):
                expected = self.global_regs[offset]
            elif offset == REG_TIME:
                self.time_offset = data - (cycle - 1)
            elif offset == REG_FAULT_LOG:
                self.check_record(cycle, data)
        elif kind == "rail":
            rail = self.rails[index]
            name, access, _, _ = RAIL_REGS[offset]
            if access == "S":
                expected = rail.shadow[name]
            elif name == "STATUS":
                self.check_status(cycle, index, data)
            elif name == "CTRL":
                expected = rail.direct["CTRL"] | (int(rail.commit_pending(cycle - 1)) << 8)
            elif access == "RW":
                expected = rail.direct[name]
            elif name == "OVERRUN":
                expected = rail.overrun
            elif name == "TELEM_I":
                self.check_telem_current(cycle, index, data)
            elif name == "SLEW_VALUE":
                expected = self.target_at(rail, cycle - 1)
            elif name == "FAULT_STATUS":
                self.check_fault_status(cycle, index, data)
        elif kind == "coef":
            bank, coef_index = offset
            expected = self.rails[index].coef[bank][coef_index] & 0xFFFFFFFF
        else:
            name, access, _, _ = PHASE_REGS[offset]
            if access == "RW":
                expected = self.phase_regs[index][offset]
            elif name == "TRIM":
                self.check_trim(cycle, index, data)
            elif name == "CURRENT":
                self.check_phase_current(cycle, index, data)
            elif name == "PH_STATUS":
                self.check_phase_status(cycle, index, data)
        if expected is not None:
            check.ok(data == expected, f"R @{cycle} addr 0x{addr:03x}: expected 0x{expected:x}, seen 0x{data:x}")

    def assigned(self, rail_index):
        assign = self.global_regs[REG_PHASE_ASSIGN]
        return sum(1 for phase in range(self.num_phases)
                   if (assign >> phase) & 1 and self.phase_rail(phase) == rail_index)

    def check_status(self, cycle, index, data):
        label = f"R @{cycle} rail {index} STATUS 0x{data:08x}"
        assigned = self.assigned(index)
        self.check.ok((data >> 20) & 0xF == assigned, f"{label}: assigned count, expected {assigned}")
        healthy = self.healthy_assigned(index)
        if self.isolation_near(cycle - 1):
            self.check.note(f"{label}: an isolation falls due around the read, healthy count not judged")
        else:
            self.check.ok((data >> 24) & 0xF == healthy, f"{label}: healthy count, expected {healthy}")
        rail = self.rails[index]
        state, prot = self.status_at(rail, cycle - 1)
        self.check.ok(data & 0x7 == state, f"{label}: rail state, expected {STATE_NAMES[state]}")
        if prot is not None:
            code = (PROT_NORMAL, PROT_CROWBAR, PROT_HICCUP, PROT_LATCHED).index(prot)
            self.check.ok((data >> 4) & 0x3 == code, f"{label}: protection state, expected {prot}")
        pending = int(rail.commit_pending(cycle - 1))
        self.check.ok((data >> 8) & 1 == pending, f"{label}: COMMIT_PENDING, expected {pending}")

        # SLEW_DONE, not judged next to a commit
        target = self.target_at(rail, cycle - 1, fraction=True)
        if target is not None and rail.last_commit < cycle - 1:
            done = int(target == rail.active["VTARGET"] << 16)
            self.check.ok((data >> 9) & 1 == done, f"{label}: SLEW_DONE, expected {done}")
        if rail.state in (RAIL_SOFT_START, RAIL_RUN) and cycle - rail.state_cycle > 2:
            low, high = rail.count.at(cycle - 1)
            count = (data >> 16) & 0xF
            self.check.ok(low <= count <= high, f"{label}: active count {count}, expected {low}..{high}")
            low, high = rail.driving.at(cycle - 1)
            count = data >> 28
            self.check.ok(low <= count <= high, f"{label}: driving count {count}, expected {low}..{high}")
        self.check.ok(data & 0x0000F0C8 == 0, f"{label}: reserved bits set")

    def check_fault_status(self, cycle, index, data):
        label = f"R @{cycle} rail {index} FAULT_STATUS 0x{data:x}"
        rail = self.rails[index]
        self.check.ok(data & ~0xF0F == 0, f"{label}: reserved bits set")
        codes = self.logged_status(rail, "code", cycle - 1, {0})
        if codes is not None:
            self.check.ok(data & 0xF in codes, f"{label}: fault code, expected one of {sorted(codes)}")
        restarts = self.logged_status(rail, "restarts", cycle - 1, 0)
        if restarts is not None:
            self.check.ok((data >> 8) & 0xF == min(restarts, 15),
                          f"{label}: consecutive restarts, expected {restarts}")

    def check_trim(self, cycle, phase, data):
        label = f"R @{cycle} phase {phase} TRIM 0x{data:x}"
        self.check.ok(data >> 12 == 0, f"{label}: bits above 11 set")
        trim = to_signed(data, 12)
        rail = self.rails[self.phase_rail(phase)]
        share = rail.commits_before(cycle - 1)["SHARE"]
        if not (share >> 28) & 1 or self.isolated[phase]:
            self.check.ok(trim == 0, f"{label}: sharing off or phase isolated, expected 0")
        else:
            bound = min((share >> 16) & 0xFFF, 2047)
            self.check.ok(abs(trim) <= bound, f"{label}: trim {trim} beyond BOUND {bound}")

    # Fault log

    def add_record(self, cycle, code, rail, phase):
        self.expected_records.append((cycle, code, rail, phase))

    def check_record(self, cycle, data):
        if not data >> 31 & 1:
            return
        code = (data >> 24) & 0xF
        rail = (data >> 20) & 1
        phase = (data >> 16) & 0xF
        stamp = data & 0xFFFF
        label = f"R @{cycle} FAULT_LOG code {code} rail {rail} phase {phase}"
        for position, (event, e_code, e_rail, e_phase) in enumerate(self.expected_records):
            if (e_code, e_rail, e_phase) == (code, rail, phase):
                earlier = [r for r in self.expected_records[:position] if r[0] < event - 16]
                self.check.ok(not earlier, f"{label}: logged ahead of older expected records {earlier}")
                if self.time_offset is not None:
                    low = ((event + self.time_offset) >> 10) & 0xFFFF
                    high = ((cycle + self.time_offset) >> 10) & 0xFFFF
                    self.check.ok(low <= stamp <= high or high < low,
                                  f"{label}: stamp {stamp} outside {low}..{high}")
                del self.expected_records[position]
                return
        self.check.ok(False, f"{label}: no such fault was seen")


    # Phase map and current settings

    def rail_phases(self, index):
        assign = self.global_regs[REG_PHASE_ASSIGN]
        return [p for p in range(self.num_phases) if (assign >> p) & 1 and self.phase_rail(p) == index]

    def itrim(self, phase):
        word = self.phase_regs[phase][0x00]
        return word & 0x3FF, word >> 16

    def iadc_latency(self):
        return self.global_regs[REG_IADC_CFG] & 0xF

    def iadc_timeout(self):
        return (self.global_regs[REG_IADC_CFG] >> 8) & 0xFF

    def adc_silent(self, phase, cycle):
        timeout = self.iadc_timeout()
        last = self.phases[phase].last_strobe
        last = self.reset_cycle if last is None else last
        return timeout != 0 and cycle - last > timeout

    def isolation_near(self, cycle):
        return any(earliest - 3 <= cycle <= latest + 1 for earliest, latest, _ in self.expect_isolation.values())

    # Rail events

    # Rail sequencing, predicted from the ports

    def traced_cycle(self, kind, index, value, earliest, latest, default):
        """Align a change that the specification allows anywhere in a window with its trace line."""
        for cycle, traced in self.segment.get((kind, index), ()):
            if earliest <= cycle <= latest and traced == value:
                return cycle
        return default

    def move_rail(self, index, cycle, state, earliest=None, latest=None, token=None):
        """Rail state change seen from a cycle on, applied at the edge before it."""
        if earliest is not None:
            cycle = self.traced_cycle("S", index, state, earliest, latest, cycle)
        window = (cycle, cycle) if earliest is None else (earliest, latest)
        self.later(cycle - 1, self.rail_edge, index, cycle, state, window, token, order=9)

    def rail_edge(self, due, index, cycle, state, window, token):
        rail = self.rails[index]
        if token is not None and token != rail.token:
            return
        if state != RAIL_OFF and not rail.direct["CTRL"] & 1:
            return
        if rail.state != state:
            rail.predicted_states.append(window + (state,))
        self.state_change(cycle, index, state)

    def control_write(self, cycle, index, enable_before, enable, commit, clear):
        """EN, COMMIT and FAULT_CLEAR of an accepted CTRL write completing in a cycle."""
        rail = self.rails[index]
        if commit and rail.state == RAIL_OFF:
            # An off rail takes its shadow at the edge that ends the write
            self.commit(cycle + 1, index)
        elif commit and not rail.commit_pending(cycle - 1):
            rail.commit_request = cycle
        if enable_before and not enable:
            if rail.commit_request is not None:
                self.commit(cycle + 1, index)
            rail.token += 1
            self.move_rail(index, cycle + 1, RAIL_OFF)
            return
        if enable and not enable_before and rail.state == RAIL_OFF:
            rail.token += 1
            self.move_rail(index, cycle + 1, RAIL_SOFT_START)
            return
        if clear:
            self.set_restarts(rail, 0, cycle + 1)
            if rail.prot == PROT_LATCHED and enable:
                self.set_prot(rail, PROT_NORMAL, cycle + CLEAR_EARLIEST, cycle + CLEAR_LATEST)
                rail.token += 1
                self.move_rail(index, cycle + CLEAR_EARLIEST, RAIL_SOFT_START, cycle + CLEAR_EARLIEST,
                               cycle + CLEAR_LATEST, rail.token)

    def rail_fault(self, cycle, index, code, earliest=None, latest=None):
        """A rail fault raised in a cycle, and the response it starts (Rail faults)."""
        rail = self.rails[index]
        if rail.state == RAIL_OFF:
            return
        if earliest is not None:
            cycle = self.traced_cycle("S", index, RAIL_FAULT, earliest + RESPONSE_EARLIEST,
                                      latest + RESPONSE_LATEST, latest + RESPONSE_LATEST) - RESPONSE_EARLIEST
        if rail.prot == PROT_NORMAL and rail.state in (RAIL_SOFT_START, RAIL_RUN):
            self.add_record(cycle, code, index, 0)
            rail.fault_cycle = cycle
            rail.fault_code = code
            self.log_status(rail, "code", {code}, cycle + RESPONSE_EARLIEST, cycle + RESPONSE_LATEST)
            rail.token += 1
            earliest = cycle if earliest is None else earliest
            latest = cycle if latest is None else latest
            self.move_rail(index, latest + RESPONSE_LATEST, RAIL_FAULT, earliest + RESPONSE_EARLIEST,
                           latest + RESPONSE_LATEST)
            if code == FAULT_OV:
                self.set_prot(rail, PROT_CROWBAR, cycle + RESPONSE_EARLIEST, cycle + RESPONSE_LATEST)
                rail.crowbar = True
            else:
                self.fault_response(cycle, index)
            return
        if rail.fault_cycle == cycle:
            # OV wins over another fault of the same cycle, both are logged
            self.add_record(cycle, code, index, 0)
            self.log_status(rail, "code", rail.status_logs["code"][-1][2] | {code}, cycle + RESPONSE_EARLIEST,
                            cycle + RESPONSE_LATEST)
            if code == FAULT_OV and rail.prot != PROT_CROWBAR:
                rail.token += 1
                self.set_prot(rail, PROT_CROWBAR, cycle + RESPONSE_EARLIEST, cycle + RESPONSE_LATEST)
                rail.crowbar = True
            return
        if rail.prot == PROT_CROWBAR and code == FAULT_VADC_TIMEOUT:
            # A timeout ends the crowbar as it would end run
            self.add_record(cycle, code, index, 0)
            self.log_status(rail, "code", {code}, cycle + RESPONSE_EARLIEST, cycle + RESPONSE_LATEST)
            rail.fault_code = code
            self.end_crowbar(cycle, index)

    def log_status(self, rail, key, value, earliest, latest=None):
        log = rail.status_logs[key]
        log.append((earliest, earliest if latest is None else latest, value))
        del log[:-8]

    def logged_status(self, rail, key, cycle, default):
        """A logged STATUS or FAULT_STATUS field in a cycle, None inside the window of a change."""
        value = default
        for earliest, latest, new in rail.status_logs[key]:
            if latest <= cycle:
                value = new
            elif earliest <= cycle:
                value = None
        return value

    def set_restarts(self, rail, count, earliest, latest=None):
        rail.restarts = count
        self.log_status(rail, "restarts", count, earliest, latest)

    def run_long_enough(self, cycle, index, entered):
        """Restarts stop counting as consecutive after a hiccup time in run with protection normal."""
        rail = self.rails[index]
        if rail.state == RAIL_RUN and rail.run_cycle == entered and rail.prot == PROT_NORMAL:
            self.set_restarts(rail, 0, cycle, cycle + RESPONSE_LATEST)

    def set_prot(self, rail, prot, earliest, latest=None):
        """Protection state, seen in STATUS from a cycle or from somewhere in a window."""
        rail.prot = prot
        self.log_status(rail, "prot", prot, earliest, latest)

    def status_at(self, rail, cycle):
        """Rail and protection state in a cycle, None where a change may or may not have happened."""
        state = RAIL_OFF
        for first, value in rail.state_log:
            if first <= cycle:
                state = value
        return state, self.logged_status(rail, "prot", cycle, PROT_NORMAL)

    def end_crowbar(self, cycle, index):
        rail = self.rails[index]
        rail.crowbar = False
        self.fault_response(cycle, index)

    def fault_response(self, cycle, index):
        """Hiccup, or latch-off with LATCH_MODE, after a fault or the end of a crowbar."""
        rail = self.rails[index]
        self.clear_requests(rail)
        if rail.direct["CTRL"] >> 1 & 1:
            self.set_prot(rail, PROT_LATCHED, cycle + RESPONSE_EARLIEST, cycle + RESPONSE_LATEST)
            return
        self.set_prot(rail, PROT_HICCUP, cycle + RESPONSE_EARLIEST, cycle + RESPONSE_LATEST)
        rail.token += 1

        # HICCUP_TIME 0 waits one cycle
        end = cycle + max(self.hiccup_time(index), 1)
        self.later(end, self.hiccup_end, index, end, rail.token, order=8)

    def hiccup_time(self, index):
        return (self.rails[index].direct["HICCUP"] & 0xFFFF) * HICCUP_UNIT

    def hiccup_end(self, due, index, end, token):
        """The hiccup time is over: restart with a soft start, or latch at the retry limit."""
        rail = self.rails[index]
        if token != rail.token or rail.prot != PROT_HICCUP:
            return
        earliest = end + RESPONSE_EARLIEST
        latest = end + RESPONSE_LATEST
        limit = (rail.direct["HICCUP"] >> 16) & 0xF
        if (limit and rail.restarts + 1 > limit) or self.healthy_assigned(index) == 0:
            self.set_prot(rail, PROT_LATCHED, earliest, latest)
            self.add_record(end, FAULT_RETRY_LIMIT, index, 0)
            # Whether a retry-limit latch is a rail fault code of its own is not specified
            self.log_status(rail, "code", rail.status_logs["code"][-1][2] | {FAULT_RETRY_LIMIT}, earliest,
                            latest)
            return
        self.set_restarts(rail, rail.restarts + 1, earliest, latest)
        self.set_prot(rail, PROT_NORMAL, earliest, latest)
        self.move_rail(index, latest, RAIL_SOFT_START, earliest, latest, rail.token)

    def plan_run(self, index, cycle):
        """Soft start ends in the cycle after the first cycle from h + 1 on with T on the target."""
        rail = self.rails[index]
        if rail.state != RAIL_SOFT_START or rail.slew is None or rail.prot != PROT_NORMAL:
            return
        self.slew_advance(rail, cycle)
        frac, _ = rail.slew
        first = max(cycle, rail.slew_loaded + 1)
        rate = rail.active["SLEW"]
        goal = rail.active["VTARGET"] << 16
        gap = abs(goal - frac)
        steps = first - cycle
        if rate == 0:
            reach = first if steps >= 1 or gap == 0 else first + 1
        else:
            reach = max(first, cycle + -(-gap // rate))
        rail.token += 1
        self.move_rail(index, reach + 1, RAIL_RUN, token=rail.token)

    # Voltage ADC requests and their timeout

    def clear_requests(self, rail):
        rail.outstanding.clear()
        rail.answered.clear()
        rail.request_token += 1

    def voltage_request(self, cycle, index):
        rail = self.rails[index]
        rail.requests.append(cycle)
        tracked = rail.state in (RAIL_SOFT_START, RAIL_RUN) or rail.prot == PROT_CROWBAR
        timeout = rail.direct["VADC_TIMEOUT"] & 0xFFF
        if rail.state == RAIL_OFF or not tracked or not timeout:
            return
        rail.outstanding.append(cycle)
        self.later(cycle + timeout + 1, self.request_timeout, index, cycle, rail.request_token, order=3)

    def voltage_answer(self, cycle, index):
        """Each strobe answers the oldest request still inside its timeout."""
        rail = self.rails[index]
        timeout = rail.direct["VADC_TIMEOUT"] & 0xFFF
        while rail.outstanding and rail.outstanding[0] + timeout < cycle:
            rail.outstanding.popleft()
        if rail.outstanding and rail.outstanding[0] < cycle:
            rail.answered.add(rail.outstanding.popleft())

    def request_timeout(self, cycle, index, request, token):
        rail = self.rails[index]
        if token != rail.request_token or request in rail.answered:
            rail.answered.discard(request)
            return
        if rail.state == RAIL_OFF:
            return
        self.rail_fault(cycle, index, FAULT_VADC_TIMEOUT)

    def commit(self, cycle, index):
        rail = self.rails[index]
        old_bank = rail.active_bank()
        old_period = rail.active["PERIOD"]
        rail.moved_from = rail.commit_request
        rail.active = dict(rail.shadow)
        rail.commits.append((cycle, dict(rail.active)))
        rail.predicted_commits.append((cycle, cycle))
        rail.commit_request = None
        rail.last_commit = cycle
        if rail.active_bank() != old_bank:
            rail.swap = "committed"
        self.slew_commit(cycle, rail)
        ov = rail.active["OV"] & 0xFFF
        uv = rail.active["UV"] & 0xFFF
        rail.window_ov = max(rail.window_ov, ov)
        rail.window_uv = min(rail.window_uv, uv)
        rail.window_wide = True
        if rail.state == RAIL_OFF:
            rail.window_ov = ov
            rail.window_uv = uv
            rail.window_wide = False

        # A new P takes over the period that began at the boundary before the commit
        period = rail.active["PERIOD"]
        if period != old_period and rail.next_boundary is not None and rail.last_boundary is not None:
            rail.period_change = (rail.last_boundary, old_period)
            for phase in self.rail_phases(index):
                self.drop_clock(phase)
            if cycle == rail.last_boundary + 1:
                rail.next_boundary = rail.last_boundary + period
                self.later(rail.next_boundary, self.boundary, index)
            else:
                self.check.note(f"C @{cycle} rail {index}: P changed {cycle - rail.last_boundary} cycles "
                                f"after the boundary")
        self.plan_run(index, cycle)

    def state_change(self, cycle, index, state):
        rail = self.rails[index]
        previous = rail.state
        rail.state = state
        rail.state_log.append((cycle, state))
        del rail.state_log[:-8]
        rail.state_cycle = cycle
        if state in (RAIL_OFF, RAIL_FAULT) or (state == RAIL_SOFT_START and previous != RAIL_SOFT_START):
            # An update still in flight when the rail leaves is abandoned (Compensator arithmetic).
            # Protection may have left normal a cycle or two earlier, so a duty due up to this
            # cycle may or may not come.
            kept = deque()
            for sample in rail.pending:
                if sample.traced_at <= cycle:
                    sample.optional = True
                    kept.append(sample)
            rail.pending = kept
            rail.held = None
        if state == RAIL_SOFT_START and previous in (RAIL_OFF, RAIL_FAULT):
            rail.soft_start_from = cycle
            rail.comps = [CompensatorRail()]
            rail.droop.clear(0)
            rail.valley_flag.clear(0)
            rail.next_banks = [rail.bank_at(cycle)]
            rail.free_at = cycle
            rail.slew = None
            rail.uv_run = 0
            self.start_phases(cycle, index)
        if state != RAIL_SOFT_START or previous != RAIL_SOFT_START:
            rail.released_from = None
        if state == RAIL_RUN:
            rail.run_cycle = cycle
            self.later(cycle + self.hiccup_time(index), self.run_long_enough, index, cycle)
        if state in (RAIL_OFF, RAIL_FAULT):
            rail.slew = None
            for phase in rail.members:
                self.phases[phase].active_from = None
            rail.members.clear()
            rail.count.set(cycle - 1, cycle + 2, 0)
            rail.driving.set(cycle - 1, cycle + 2, 0)
            rail.above = rail.below = (0, 0)
        if state == RAIL_FAULT:
            rail.comps = [CompensatorRail()]
        if state == RAIL_OFF:
            rail.off_from = cycle
            rail.crowbar = False
            self.set_prot(rail, PROT_NORMAL, cycle)
            self.set_restarts(rail, 0, cycle)
            rail.period_change = None
            self.clear_requests(rail)
            rail.window_ov = rail.active["OV"] & 0xFFF
            rail.window_uv = rail.active["UV"] & 0xFFF
            rail.window_wide = False
            if rail.commit_request is not None:
                rail.commit_request = None
            rail.next_boundary = None
            rail.last_boundary = None
            rail.telem_current.set(cycle, cycle + 1, 0)
        if state == RAIL_SOFT_START:
            rail.crowbar = False
            rail.slew_loaded = None
            if previous != RAIL_SOFT_START:
                self.clear_requests(rail)

        # The master counter starts at 0 in the first cycle out of off
        if previous == RAIL_OFF and state != RAIL_OFF:
            rail.period_start = cycle
            rail.last_boundary = None
            rail.requests = []
            rail.next_boundary = cycle + rail.active["PERIOD"]
            self.later(rail.next_boundary, self.boundary, index)

    def voltage_strobe(self, cycle, index, code):
        rail = self.rails[index]
        if rail.state == RAIL_OFF:
            return
        trim = rail.commits_before(cycle)["VTRIM"]
        value = trim_voltage(code, to_signed(trim & 0xFFF, 12), trim >> 16)
        self.later(cycle + SENSE_CYCLES, self.hand_over, index, value, cycle)

    def hand_over(self, cycle, index, value, strobe):
        """A trimmed sample reaches the compensator 4 cycles after its strobe."""
        rail = self.rails[index]
        check = self.check
        traced = rail.trimmed.pop(cycle, None)
        if cycle > self.trace_end:
            return
        if rail.state == RAIL_OFF:
            # A sample strobed while the rail was on may still be handed over after the rail went
            # off (Voltage ADC). The compensator does not take it, so it gives no duty.
            if traced is not None:
                check.ok(traced[0] == value, f"E @{cycle} rail {index}: trimmed {traced[0]}, expected {value} "
                         f"from the strobe at {strobe}")
            return
        if traced is not None:
            check.ok(traced[0] == value, f"E @{cycle} rail {index}: trimmed {traced[0]}, expected {value} "
                     f"from the strobe at {strobe}")
        else:
            check.ok(False, f"E @{cycle} rail {index}: no trimmed sample traced for the strobe at {strobe}")

        # Crowbar release, by samples handed over after the crowbar started
        if rail.prot == PROT_CROWBAR and rail.fault_cycle < cycle and \
                value <= (rail.active["OV"] >> 16) & 0xFFF:
            self.end_crowbar(cycle, index)
        first = rail.prot == PROT_NORMAL and rail.slew is None and rail.state == RAIL_SOFT_START
        self.check_window(cycle, index, value)

        # The first sample of a soft start loads the target in its hand-over cycle, after the window
        # check and even when it is above OV, because the protection it trips is seen only after
        # that cycle
        if first:
            rail.slew = (value << 16, cycle)
            rail.slew_loaded = cycle

        # The compensator takes samples in soft start and run with protection normal
        taken = rail.state in (RAIL_SOFT_START, RAIL_RUN) and rail.prot == PROT_NORMAL
        if not taken:
            self.model_target(cycle, index, traced[1] if traced else None)
            return
        if first:
            self.plan_run(index, cycle)
        target = self.model_target(cycle, index, traced[1] if traced else None)
        if rail.state == RAIL_SOFT_START and rail.released_from is None and value <= SOFT_DISCHARGED:
            rail.released_from = cycle + 1

        low, high = rail.droop.at(cycle)
        droops = list(range(low, high + 1)) if high - low < 16 else [low, high]
        low, high = rail.driving.at(cycle)
        counts = list(range(max(low, 1), max(high, 1) + 1))
        low, high = rail.valley_flag.at(cycle)
        valley_flags = list(range(low, high + 1))

        # Hold rule
        start = cycle
        if rail.held is not None and not rail.held.replaced and cycle < rail.held.start:
            rail.held.replaced = True
            rail.overrun = min(rail.overrun + 1, 0xFFFF)
            rail.pending.remove(rail.held)
            start = rail.held.start
            rail.next_banks = rail.held.banks
        elif cycle < rail.free_at:
            start = rail.free_at
        own = ((start + (self.time_offset or 0)) & 1) == index
        rail.free_at = start + 1 + (BUSY_OWN_SLOT if own else BUSY_OTHER_SLOT)
        traced_at = start + (TRACE_OWN_SLOT if own else TRACE_OTHER_SLOT)

        sample = Sample(strobe, cycle, start, value, target, droops, counts, rail.next_banks,
                        rail.cfg_at(cycle), traced_at, rail.commits_before(cycle)["FEEDFORWARD"] & 0xFFFF, first,
                        soft_start=rail.state == RAIL_SOFT_START, valley_flags=valley_flags)
        rail.held = sample if start > cycle else None
        rail.pending.append(sample)
        rail.next_banks = [rail.bank_at(start)]
        if rail.swap == "committed":
            rail.swap = "started"
            sample.ends_swap = True
        self.fast_add_request(cycle, index, [sat(target - droop - value, 16) for droop in droops])

    def slew_advance(self, rail, cycle):
        """Move the slewed target up to a cycle."""
        if rail.slew is None:
            return
        frac, at = rail.slew
        steps = cycle - at
        if steps <= 0:
            return
        rail.slew = (slew_step(frac, rail.active["VTARGET"], rail.active["SLEW"], steps), cycle)

    def slew_commit(self, cycle, rail):
        previous = rail.commits[-2][1] if len(rail.commits) >= 2 else rail.initial_active
        saved = rail.active
        rail.active = previous
        self.slew_advance(rail, cycle)
        rail.active = saved

    def model_target(self, cycle, index, traced):
        """Integer part of the slewed target in a cycle, checked against the trace."""
        rail = self.rails[index]
        if rail.slew is None:
            expected = 0
        else:
            self.slew_advance(rail, cycle)
            expected = rail.slew[0] >> 16
        if traced is not None:
            self.check.ok(expected == traced, f"E @{cycle} rail {index}: slewed target {traced}, expected {expected}")
        return expected

    def target_at(self, rail, cycle, fraction=False):
        """Slewed target in a cycle that the model has not passed yet, by default its integer part."""
        state = self.status_at(rail, cycle)[0]
        if state not in (RAIL_SOFT_START, RAIL_RUN):
            return 0
        if rail.state != state:
            return None
        if rail.slew is None:
            return 0
        frac, at = rail.slew
        if at > cycle:
            return None
        if cycle > at:
            frac = slew_step(frac, rail.active["VTARGET"], rail.active["SLEW"], cycle - at)
        return frac if fraction else frac >> 16

    def check_window(self, cycle, index, value):
        rail = self.rails[index]
        if rail.state not in (RAIL_SOFT_START, RAIL_RUN) or rail.prot != PROT_NORMAL:
            return
        ov_new = rail.active["OV"] & 0xFFF
        uv_new = rail.active["UV"] & 0xFFF
        if value > rail.window_ov:
            self.rail_fault(cycle, index, FAULT_OV)
        uv_count = max((rail.active["UV"] >> 16) & 0xFF, 1)
        if rail.state == RAIL_RUN:
            if value < rail.window_uv:
                rail.uv_run += 1
                if rail.uv_run >= uv_count:
                    self.rail_fault(cycle, index, FAULT_UV)
            else:
                rail.uv_run = 0
        target = rail.active["VTARGET"]
        self.slew_advance(rail, cycle)
        slew_done = rail.slew is not None and rail.slew[0] == target << 16
        # Samples in the commit cycle and the cycle after it do not narrow the window
        after_commit = rail.last_commit is None or cycle - rail.last_commit >= 2
        if rail.window_wide and uv_new <= value <= ov_new and slew_done and after_commit:
            rail.window_ov = ov_new
            rail.window_uv = uv_new
            rail.window_wide = False

    def duty(self, cycle, index, value):
        rail = self.rails[index]
        check = self.check
        while rail.pending and rail.pending[0].optional and cycle - rail.pending[0].raw_cycle > LATENCY_LIMIT:
            rail.pending.popleft()
        if not rail.pending:
            check.ok(False, f"D @{cycle} rail {index}: duty {value} with no sample waiting")
            return
        sample = rail.pending.popleft()
        latency = cycle - sample.raw_cycle
        check.ok(latency <= LATENCY_LIMIT, f"D @{cycle} rail {index}: latency {latency} cycles "
                 f"from the strobe at {sample.raw_cycle}")
        check.ok(cycle == sample.traced_at, f"D @{cycle} rail {index}: duty traced {cycle - sample.start} cycles "
                 f"after its update start at {sample.start}, expected at {sample.traced_at}")

        # Every setting the specification leaves open gives one candidate per filter state. A duty
        # held at a clamp often fits several of them, so we keep every state that fits and let
        # later duties decide.
        candidates = []
        choices = [(bank, droop, count, valley) for bank in sample.banks for droop in sample.droops
                   for count in sample.counts for valley in sample.valley_flags]
        for comp in rail.comps:
            for bank, droop, count, valley in choices:
                error = sat(sample.target - droop - sample.value, 16)
                trial = comp.copy()
                if sample.first:
                    trial.preset(preset_duty(sample.value, sample.vin_gain, sample.config))
                result = trial.step(error, rail.coef[bank], sample.config, count, sample.soft_start,
                                    sample.target - droop, sample.vin_gain, valley)
                candidates.append((result, trial))
        match = [c for c in candidates if c[0].duty == value]
        if match:
            result = match[0][0]
            check.ok(True, "")
        else:
            result = candidates[0][0]
            match = candidates[:1]
            check.ok(False, f"D @{cycle} rail {index}: duty {value}, expected {result.duty} "
                     f"(sample {sample.value} at {sample.entry}, T {sample.target}, D {sample.droops}, "
                     f"N {sample.counts}, V {sample.valley_flags}, e {result.error}, f {result.output_error}, "
                     f"bank {sample.banks}, "
                     f"u {result.output}{', soft start' if sample.soft_start else ''})")
        states = {}
        for _, state in match:
            states.setdefault(state.key(), state)
        if len(states) > COMP_STATES_MAX:
            check.note(f"D @{cycle} rail {index}: {len(states)} filter states fit, kept {COMP_STATES_MAX}")
        rail.comps = list(states.values())[:COMP_STATES_MAX]
        rail.duties.append((cycle, value, result.ontime, latency))
        if sample.ends_swap:
            rail.swap = cycle

    # Timebase and rail current

    def boundary(self, cycle, index):
        rail = self.rails[index]
        if rail.next_boundary != cycle:
            return
        self.check_requests(cycle, index)
        rail.last_boundary = cycle
        rail.period_start = cycle
        rail.next_boundary = cycle + rail.active["PERIOD"]
        self.later(rail.next_boundary, self.boundary, index)
        if rail.commit_request is not None and rail.commit_request < cycle:
            self.later(cycle, self.boundary_commit, index, order=9)

        # Sum of the latest averages of the active and shedding phases, and their valley flags
        period = rail.active["PERIOD"]
        low = high = 0
        flags = []
        maybe = []
        for phase in self.rail_phases(index):
            track = self.phases[phase]
            self.widen_for_skips(phase, cycle, period)
            average_low, average_high = track.average.at(cycle)
            changing = any(edge is not None and abs(edge - cycle) <= 2 + ENABLE_LAG
                           for edge in (track.enable_fall, track.enable_rise, track.isolated_at))
            if changing:
                low += min(0, average_low)
                high += max(0, average_high)
            elif track.enable and not self.isolated[phase]:
                low += average_low
                high += average_high

            # Only active and shedding phases count for V. A waking phase can stay in the sum
            # above because its average is 0, but its cleared flag must not clear V.
            moved = rail.members.changed.get(phase)
            driving = rail.members.get(phase) in ("active", "shedding")
            if changing or (moved is not None and abs(moved - cycle) <= 2):
                maybe.append(track.flag.at(cycle))
            elif driving and track.enable and not self.isolated[phase]:
                flags.append(track.flag.at(cycle))
        valley = self.rail_valley(flags, maybe)
        self.later(cycle + RAIL_CURRENT_DELAY, self.rail_current_ready, index, cycle, low, high, valley)

    def boundary_commit(self, cycle, index):
        """A pending commit moves at the boundary, seen from the next cycle (Commit)."""
        rail = self.rails[index]
        if rail.commit_request is None or rail.state == RAIL_OFF:
            return
        if rail.shadow["PERIOD"] != rail.active["PERIOD"] and rail.period_change is not None:
            # A second change of P waits until every phase runs the present P (Commit,
            # Interleaving). The model does not place phase period starts, so inside the longest
            # first period after the last change (P + P / 4 of the old P) it takes the boundary
            # from the commit line.
            start, old = rail.period_change
            if cycle < start + old + (old >> 2):
                traced = [c for c, _ in self.segment.get(("C", index), ()) if c == cycle + 1]
                if not traced:
                    self.check.note(f"B @{cycle} rail {index}: change of P may still wait, no commit traced")
                    return
                self.commit(cycle + 1, index)
                rail.predicted_commits[-1] = (start + 1, start + old + (old >> 2) + rail.active["PERIOD"] + 1)
                return
        self.commit(cycle + 1, index)

    def check_requests(self, cycle, index):
        """Voltage requests of the period that ends at this boundary."""
        rail = self.rails[index]
        begin = rail.period_start
        seen = [q for q in rail.requests if begin < q <= cycle]
        rail.requests = [q for q in rail.requests if q > cycle]
        count = len(self.rail_phases(index))
        if count == 0 or cycle > self.trace_end:
            return
        step = ((cycle - begin) * (65536 // count)) >> 16
        expected = [begin + k * step + 1 for k in range(count)]
        self.check.ok(seen == expected, f"Q @{begin} rail {index}: requests at {seen[:12]} in the period "
                      f"from {begin} to {cycle}, expected {expected}")

    # Period placement

    def slot_offset(self, index, phase, start):
        """The phase's slot offset seen at a period start, or None when it has no slot then or an
        update that the model places near the start leaves the offset open."""
        rail = self.rails[index]
        period = rail.active["PERIOD"]

        def offset(slotted):
            if phase not in slotted:
                return None
            return slotted.index(phase) * ((period * (65536 // len(slotted))) >> 16)

        settled = ()
        candidates = set()
        for time, slotted in rail.members.layouts:
            if time + OFFSET_LATE < start:
                settled = slotted
            elif time - OFFSET_EARLY <= start:
                candidates.add(offset(slotted))
        candidates.add(offset(settled))

        # A layout without the phase is its own add or its shed, and a shed phase starts no period
        if len(candidates) > 1:
            candidates.discard(None)
        return candidates.pop() if len(candidates) == 1 else None

    def period_settled(self, rail, cycle):
        """No change of P in the three longest periods before a cycle, so the master counter and
        every phase run the present P."""
        if rail.period_change is None:
            return True
        old = rail.period_change[1]
        return rail.period_change[0] + 3 * (old + (old >> 2)) < cycle

    def clock_running(self, index, phase):
        """The phase runs periods that the model can follow: its rail regulates and the phase
        states are known. A shed that the model left open is settled by the enable fall that ends
        it, so one without a fall after the longest shed period did not happen."""
        rail = self.rails[index]
        period = rail.active["PERIOD"]
        open_move = rail.undecided is not None and self.now - rail.undecided[1] <= 2 * (period + (period >> 2))
        return (rail.state in (RAIL_SOFT_START, RAIL_RUN) and rail.prot == PROT_NORMAL and not rail.crowbar
                and not open_move and not self.isolated[phase] and phase not in self.expect_isolation
                and self.period_settled(rail, self.now))

    def drop_clock(self, phase, why=None):
        track = self.phases[phase]
        if track.clock is not None and why:
            self.check.note(f"P @{self.now} phase {phase}: periods no longer placed, {why}")
        track.clock = None

    def start_clock(self, cycle, phase, index):
        """A phase whose enable rose starts running: at once in soft start, after its wake when
        added. Its first period starts where the master counter equals its offset."""
        if index >= self.num_rails:
            return
        rail = self.rails[index]
        state = rail.members.get(phase)
        if state not in ("waking", "active") or not self.clock_running(index, phase):
            return
        if state == "active":
            earliest = latest = cycle - ENABLE_LAG
        else:
            wake = ((rail.active["PHASE_CTRL"] >> 16) & 0xFF) * 16
            earliest = cycle - WAKE_EARLY + wake
            latest = cycle + WAKE_LATE + wake
        min_on = rail.active["PWM_TIMING"] & 0xFF
        # Pulse placement: the count of phase p starts at (bitrev4(p) * MIN_ON) >> 4
        start = (BITREV4[phase & 15] * min_on) >> 4
        clock = PeriodClock(index, cycle, counts={(0, start)} if min_on else None)
        self.phases[phase].clock = clock
        self.later(latest + LENGTH_DELAY, self.first_period, phase, clock, earliest, latest)

    def first_period(self, cycle, phase, clock, earliest, latest):
        track = self.phases[phase]
        if track.clock is not clock:
            return
        index = clock.rail
        rail = self.rails[index]
        if not self.clock_running(index, phase) or rail.members.get(phase) not in ("waking", "active"):
            self.drop_clock(phase)
            return
        period = rail.active["PERIOD"]
        offset = self.slot_offset(index, phase, cycle - LENGTH_DELAY)
        if offset is None:
            self.drop_clock(phase, "slot open at the first period")
            return
        first = earliest + (rail.period_start + offset - earliest) % period
        if first + LENGTH_DELAY > cycle:
            self.later(first + LENGTH_DELAY, self.first_period, phase, clock, earliest, latest)
            return

        # Every offset the phase may have seen until its first start must be this one, and an end
        # of the wake that is not known closely enough must not straddle that start
        seen = list(range(earliest, first, OFFSET_EARLY + OFFSET_LATE)) + [first]
        if latest > first or any(self.slot_offset(index, phase, when) != offset for when in seen):
            self.drop_clock(phase, "first period open")
            return
        clock.start = first
        self.period_length(cycle, phase, clock)

    def period_length(self, cycle, phase, clock):
        """A phase takes its period length from its lateness against its offset (Interleaving)."""
        track = self.phases[phase]
        if track.clock is not clock:
            return
        index = clock.rail
        rail = self.rails[index]
        start = clock.start
        period = rail.active["PERIOD"]
        offset = self.slot_offset(index, phase, start)
        if offset is None or not self.clock_running(index, phase):
            self.drop_clock(phase, "slot offset open")
            return
        late = (start - rail.period_start - offset) % period
        if late >= (period + 1) // 2:
            late -= period
        limit = period >> 2
        clock.length = period - max(-limit, min(late, limit))
        self.later(start + clock.length, self.period_begin, phase, clock, order=1)

    def period_begin(self, cycle, phase, clock):
        """A period ends and the next one starts. A shedding phase stops after its last period, and
        one that became shedding too close to the end may still run one more."""
        track = self.phases[phase]
        if track.clock is not clock:
            return
        index = clock.rail
        rail = self.rails[index]
        self.close_period(phase, clock, cycle)
        state = rail.members.get(phase)
        if state == "shedding" and rail.members.changed.get(phase, -NEVER) < cycle - OFFSET_LATE:
            self.drop_clock(phase)
            return
        if state not in ("waking", "active") or not self.clock_running(index, phase):
            self.drop_clock(phase, "phase state near a period start")
            return
        clock.start = cycle
        clock.length = None
        clock.pulsed = False
        clock.rise = None
        self.later(cycle + LENGTH_DELAY, self.period_length, phase, clock)

    def close_period(self, phase, clock, end):
        """Keep the end of a period, and judge its pulse or skip against the light-load rule."""
        clock.ends.append((end, clock.pulsed))
        del clock.ends[:-64]
        rail = self.rails[clock.rail]
        start = clock.start

        # The decision reads the settings of its start. A commit next to it, or sharing, whose trim
        # the model does not know, leaves the pairs open.
        near = [values for moved, values in rail.commits
                if start - ONTIME_EARLY <= moved <= start + ONTIME_LATE]
        regs = rail.commits_before(start - ONTIME_EARLY)
        timing = regs["PWM_TIMING"]
        if any(values["PWM_TIMING"] != timing or values["PERIOD"] != regs["PERIOD"] for values in near) or \
                any((values["SHARE"] >> 28) & 1 for values in [regs] + near):
            clock.counts = None
            return
        min_on = timing & 0xFF
        skip = (timing >> 24) & 0xFF

        # On-times of the traced duties that may be in force at the start, 0 before the first duty
        # of this soft start
        first = rail.soft_start_from if rail.soft_start_from is not None else -NEVER
        duties = [(c, ontime_of(d, regs["PERIOD"])) for c, d, _, _ in rail.duties[-64:]
                  if first <= c <= start + ONTIME_LATE]
        before = [t for c, t in duties if c < start - ONTIME_EARLY]
        ontimes = {before[-1] if before else 0} | {t for c, t in duties if c >= start - ONTIME_EARLY}
        pulsed = clock.pulsed
        counts = clock.counts if clock.counts is not None else every_count(min_on)
        after, judged = light_load_step(counts, ontimes, skip, min_on, pulsed)
        if judged:
            what = "a pulse" if pulsed else "no pulse"
            self.check.ok(bool(after), f"P @{start} phase {phase}: {what} in the period to {end}, which no "
                          f"light-load count and dither index allows (on-times {sorted(ontimes)}, SKIP {skip}, "
                          f"MIN_ON {min_on})")
        clock.counts = after or None

    def clock_rise(self, cycle, phase):
        track = self.phases[phase]
        clock = track.clock
        if clock is None:
            return
        if clock.start is None or clock.pulsed:
            self.drop_clock(phase, "rise outside the periods placed")
            return
        clock.pulsed = True
        clock.rise = cycle

    def clock_fall(self, cycle, phase, forced):
        """A pulse lies across the middle of its period, centred unless a duty arrived during it.
        A phase whose periods are not placed takes them from a centred pulse in its own slot."""
        track = self.phases[phase]
        clock = track.clock
        index = self.phase_rail(phase)
        if clock is not None:
            if clock.rise is None or clock.length is None:
                return
            middle = clock.start + (clock.length >> 1)
            width = cycle - clock.rise
            rail = self.rails[clock.rail]
            moved = any(clock.start - ONTIME_EARLY <= c <= cycle for c, _, _, _ in rail.duties[-32:])
            if not forced and (not clock.rise < middle <= cycle or
                               (not moved and clock.rise + (width + 1) // 2 != middle)):
                self.drop_clock(phase, f"pulse {clock.rise} to {cycle} off the period from {clock.start}")
            return
        if forced or index >= self.num_rails or track.rise is None:
            return
        rail = self.rails[index]
        if rail.members.get(phase) != "active" or not self.clock_running(index, phase) or \
                track.enable_rise is None or track.rise <= track.enable_rise:
            return
        period = rail.active["PERIOD"]
        width = cycle - track.rise
        start = track.rise + (width + 1) // 2 - (period >> 1)
        offset = self.slot_offset(index, phase, start)
        if offset is None or (start - rail.period_start - offset) % period or start <= track.enable_rise:
            return

        # A start one count later with a period one count shorter places the pulse alike, and the
        # next start is the same for both
        clock = PeriodClock(index, track.rise, start, period)
        clock.pulsed = True
        clock.rise = track.rise
        track.clock = clock
        self.later(start + period, self.period_begin, phase, clock, order=1)

    def skip_ends(self, phase, since):
        """Ends of the periods without a pulse after the one that holds `since`, or None when the
        model has not placed every period since then."""
        clock = self.phases[phase].clock
        if clock is None or clock.since > since:
            return None
        return [end for end, pulsed in clock.ends if end > since and not pulsed]

    def skipped_averages(self, phase, cycle, since):
        """Averages of the skipped periods that ended since the last pulse, each from the latest
        sample at its end. True when they were placed, False when the model cannot place them."""
        track = self.phases[phase]
        ends = self.skip_ends(phase, since)
        if ends is None:
            return False
        latency = self.iadc_latency()
        zero, gain = self.itrim(phase)
        oldest = track.samples[0][0] if track.samples else NEVER

        # An end is taken once every sample near it has been seen, and one whose average may
        # already count before that leaves the phase to the wide bound
        for end in ends:
            if end <= track.skip_end:
                continue
            if end + latency + 2 >= cycle:
                if end + AVERAGE_EARLIEST <= cycle:
                    return False
                continue
            near = [code for strobe, code, _ in track.samples if end - latency - 2 <= strobe <= end + latency + 2]
            before = [code for strobe, code, _ in track.samples if strobe < end - latency - 2]
            if not before or oldest >= end - latency - 2 - IADC_INTERVAL_MAX:
                return False
            codes = near + before[-1:]
            values = [current_average(code, code, zero, gain) for code in codes if code not in (0, ICODE_MAX)]
            flags = [0] * len(values)

            # A clipped period keeps the average and the flag before it
            if len(values) < len(codes):
                low, high = track.average.last()
                values += [low, high]
                flags += list(track.flag.last())
            track.average.set(end + AVERAGE_EARLIEST, end + AVERAGE_LATEST + 1, min(values), max(values))
            track.flag.set(end + AVERAGE_EARLIEST, end + AVERAGE_LATEST + 1, min(flags), max(flags))
            track.skip_end = end
            track.skip_open = True
        return True

    def widen_for_skips(self, phase, cycle, period, since=None, force=False):
        """A phase that has not risen for a while may have ended skipped periods. The model places
        them where it follows the phase's periods, and otherwise takes every sample since as a
        candidate."""
        track = self.phases[phase]
        if not track.enable or self.isolated[phase]:
            return
        if since is None:
            marks = [edge for edge in (track.rise, track.enable_rise) if edge is not None]
            if not marks:
                return
            since = max(marks)
        if not force and self.skipped_averages(phase, cycle, since):
            return
        if cycle - since <= SKIP_GAP * period and not force:
            return
        zero, gain = self.itrim(phase)
        low, high = track.average.last()
        for strobe, code, _ in track.samples:
            if strobe >= since and 0 < code < ICODE_MAX:
                value = current_average(code, code, zero, gain)
                low = min(low, value)
                high = max(high, value)
        if (low, high) != track.average.last() or not track.skip_open:
            track.average.set(since, NEVER, low, high)

        # A skipped period clears the flag and a clipped one keeps it
        flag = track.flag.last()
        if flag[0] or not track.skip_open:
            track.flag.set(since, NEVER, 0, flag[1])
        track.skip_open = True

    @staticmethod
    def rail_valley(flags, maybe):
        """Range of V from the flag ranges of the phases that contribute and of those that may:
        1 needs at least one contributing phase and a set flag on each of them."""
        can_set = all(high == 1 for _, high in flags) and any(high == 1 for _, high in flags + maybe)
        can_clear = not flags or any(low == 0 for low, _ in flags + maybe)
        return (0 if can_clear else 1, 1 if can_set else 0)

    def rail_current_ready(self, cycle, index, boundary, low, high, valley=(0, 0)):
        rail = self.rails[index]
        traced = rail.traced_current.pop(cycle, None)
        if rail.state == RAIL_OFF or cycle > self.trace_end:
            return

        # The current of a boundary before the rail went off is neither judged nor used
        if rail.off_from is not None and rail.off_from > boundary:
            return
        if traced is None:
            self.check.ok(False, f"I @{cycle} rail {index}: no rail current traced for the boundary at {boundary}")
        else:
            self.check.ok(low <= traced <= high, f"I @{cycle} rail {index}: rail current {traced}, expected "
                          f"{low}..{high} from the boundary at {boundary}")

        # A soft start keeps D and V at 0 until the current of a boundary after its first cycle
        r_ll = rail.active["DROOP"]
        if rail.soft_start_from is None or boundary > rail.soft_start_from:
            rail.droop.set(cycle + DROOP_SETTLE, cycle + DROOP_SETTLE, droop_codes(r_ll, low),
                           droop_codes(r_ll, high))
            rail.valley_flag.set(cycle + DROOP_SETTLE, cycle + DROOP_SETTLE, *valley)
            rail.valley_log.append((boundary,) + tuple(valley))

        # Telemetry average, bounded from both ends because it is monotonic in its inputs
        shift = rail.direct["TELEM_CFG"] & 0xF
        old_low, old_high = rail.telem_current.last()
        new_low = old_low + (((low << 4) - old_low) >> shift)
        new_high = old_high + (((high << 4) - old_high) >> shift)
        rail.telem_current.set(boundary + TELEM_EARLIEST, boundary + TELEM_LATEST, new_low, new_high)
        self.phase_rule(cycle, index, low, high)

    # Phase management

    def unused_healthy(self, index):
        rail = self.rails[index]
        return [p for p in self.rail_phases(index) if not self.isolated[p] and p not in rail.members
                and p not in self.expect_isolation]

    def limits(self, regs):
        ctrl = regs["PHASE_CTRL"]
        phase_max = max((ctrl >> 4) & 0xF, 1)
        phase_min = min(max(ctrl & 0xF, 1), phase_max)
        return phase_min, phase_max

    def set_count(self, index, earliest, latest):
        rail = self.rails[index]
        count = len(rail.counted())
        rail.count.set(earliest, latest, count)

    def set_driving(self, index, earliest, latest):
        rail = self.rails[index]
        count = sum(1 for state in rail.members.values() if state in ("active", "shedding"))
        rail.driving.set(earliest, latest, count)

    def start_phases(self, cycle, index):
        """Soft start activates the lowest healthy phases at once, with no wake time."""
        rail = self.rails[index]
        _, phase_max = self.limits(rail.active)
        rail.members.clear()
        for phase in self.unused_healthy(index)[:phase_max]:
            rail.members[phase] = "active"
        for phase in rail.members:
            self.phases[phase].active_from = cycle + 1
        rail.above = rail.below = (0, 0)
        rail.hold_off = 0
        rail.fast_update = None
        self.set_count(index, cycle - 1, cycle + 1)
        self.set_driving(index, cycle, cycle + 2)

    def add_phases(self, update, index, goal):
        """Fill the rail up to a goal count in the update of the given cycle."""
        rail = self.rails[index]
        _, phase_max = self.limits(rail.active)
        wanted = min(goal, phase_max) - len(rail.counted())
        added = 0
        wake = ((rail.active["PHASE_CTRL"] >> 16) & 0xFF) * 16
        for phase in self.unused_healthy(index):
            if added >= wanted:
                break
            rail.members[phase] = "waking"
            self.member_due[phase] = (update + 6, 1)
            self.later(update + wake, self.wake_done, index, phase, update)
            added += 1
        for phase in sorted(p for p, state in rail.members.items() if state == "shedding"):
            if added >= wanted:
                break
            rail.members[phase] = "active"
            self.phases[phase].active_from = update + 1
            self.member_due.pop(phase, None)
            added += 1
        if added:
            self.set_count(index, update + 1, update + 1)
        return added

    def wake_done(self, cycle, index, phase, update):
        rail = self.rails[index]
        if rail.members.get(phase) == "waking":
            rail.members[phase] = "active"
            self.phases[phase].active_from = cycle
            self.set_driving(index, cycle, cycle + 3)

    def shed_phase(self, update, index):
        """One shed, the highest waking phase if there is one, else the highest active phase."""
        rail = self.rails[index]
        waking = sorted(p for p, state in rail.members.items() if state == "waking")
        active = sorted(p for p, state in rail.members.items() if state == "active")
        if waking:
            del rail.members[waking[-1]]
            self.member_due[waking[-1]] = (update + 6, 0)
        elif active:
            rail.members[active[-1]] = "shedding"
            self.phases[active[-1]].active_from = None
            period = rail.active["PERIOD"]
            self.member_due[active[-1]] = (update + 2 * (period + (period >> 2)), 0)
        self.set_count(index, update + 1, update + 1)

    def phase_rule(self, cycle, index, low, high):
        """The load decision of one boundary, from the model's own rail current, in the update 2
        cycles after it."""
        rail = self.rails[index]
        regs = rail.active
        ctrl = regs["PHASE_CTRL"]
        phase_min, phase_max = self.limits(regs)
        debounce = max((ctrl >> 8) & 0xFF, 1)
        count = len(rail.counted())
        update = cycle + 2
        if rail.state != RAIL_RUN or count == 0:
            rail.above = rail.below = (0, 0)
            return
        if count > phase_max:
            self.shed_phase(update, index)
            rail.above = rail.below = (0, 0)
            return
        if not (ctrl >> 24) & 1:
            rail.above = rail.below = (0, 0)
            rail.hold_off = 0
            return

        # Decisions next to a fast-add update are dropped
        fast = rail.fast_update
        if fast is not None and fast - 1 <= cycle <= fast:
            rail.above = rail.below = (0, 0)
            return

        level = regs["PHASE_LEVEL"]
        add_level = level & 0xFFFF
        shed_level = level >> 16
        above = (low > count * add_level, high > count * add_level)
        below = (not above[1] and high < (count - 1) * shed_level, not above[0] and low < (count - 1) * shed_level)
        rail.above = tuple(rail.above[k] + 1 if above[k] else 0 for k in range(2))
        rail.below = tuple(rail.below[k] + 1 if below[k] else 0 for k in range(2))
        holding = rail.hold_off > 0
        if holding:
            rail.hold_off -= 1
            rail.below = (0, 0)
        unused = len(self.unused_healthy(index)) + sum(1 for s in rail.members.values() if s == "shedding")

        if rail.above[1] >= debounce and count < phase_max and unused:
            if rail.above[0] < debounce:
                self.check.note(f"I @{cycle} rail {index}: add decision open, current {low}..{high}")
                rail.undecided = ("add", update)
                return
            goals = [min(phase_max, 1 + sum(1 for n in range(1, MAX_PHASES) if value > n * add_level))
                     for value in (low, high)]
            if goals[0] != goals[1]:
                self.check.note(f"I @{cycle} rail {index}: sized add open between {goals[0]} and {goals[1]}")
            self.add_phases(update, index, goals[0])
            rail.above = rail.below = (0, 0)
        elif rail.below[1] >= debounce and count > phase_min:
            if rail.below[0] < debounce:
                self.check.note(f"I @{cycle} rail {index}: shed decision open, current {low}..{high}")
                rail.undecided = ("shed", update)
                return
            self.shed_phase(update, index)
            rail.above = rail.below = (0, 0)

    def fast_add_request(self, cycle, index, errors):
        """A large raw error fills the rail to PHASE_MAX in the update of cycle h + 2."""
        rail = self.rails[index]
        regs = rail.active
        level = regs["FAST_ADD"] & 0xFFF
        if not level or rail.state != RAIL_RUN or rail.crowbar or not (regs["PHASE_CTRL"] >> 24) & 1:
            return
        requested = [error > level for error in errors]
        if not any(requested):
            return
        if not all(requested):
            self.check.note(f"E @{cycle} rail {index}: fast add open, errors {errors}")
            return
        update = cycle + 2
        rail.fast_update = update
        rail.hold_off = max((regs["FAST_ADD"] >> 16) & 0xFF, 1)
        rail.above = rail.below = (0, 0)
        _, phase_max = self.limits(regs)
        self.later(update, self.fast_add_update, index, phase_max)

    def fast_add_update(self, cycle, index, phase_max):
        rail = self.rails[index]
        if rail.state != RAIL_RUN or rail.crowbar or not (rail.active["PHASE_CTRL"] >> 24) & 1:
            rail.hold_off = 0
            return
        self.add_phases(cycle, index, self.limits(rail.active)[1])

    def remove_phase(self, phase, earliest, latest):
        """An isolated phase leaves its rail, and the restore goal refills it in the same update."""
        index = self.phase_rail(phase)
        if index >= self.num_rails:
            return
        rail = self.rails[index]
        if phase not in rail.members:
            return
        rail.members.pop(phase)
        self.phases[phase].active_from = None
        self.set_driving(index, earliest, latest)
        if rail.state not in (RAIL_SOFT_START, RAIL_RUN) or rail.crowbar:
            self.set_count(index, earliest, latest)
            return
        phase_min, _ = self.limits(rail.active)
        if len(rail.counted()) < phase_min and self.add_phases(earliest, index, phase_min):
            rail.count.changes[-1] = (earliest, latest) + rail.count.changes[-1][2:]
        else:
            self.set_count(index, earliest, latest)

        # No waking or active phase left is a rail fault in the cycle of the update
        if not rail.counted() and rail.prot == PROT_NORMAL:
            self.rail_fault(latest - 2, index, FAULT_NO_PHASE, earliest + 1, latest - 2)

    # Isolation

    def isolate(self, phase, cause, earliest, latest):
        if self.isolated[phase] or phase in self.expect_isolation:
            return
        self.expect_isolation[phase] = (earliest, latest, cause)
        self.drop_clock(phase)
        self.phases[phase].cause = cause
        self.phases[phase].isolated_at = latest
        self.add_record(earliest, cause, self.phase_rail(phase), phase)
        self.remove_phase(phase, earliest - 2, latest + 1)

    def peer_side(self, peer, cycle, clip):
        """True when a peer is on the other side of a clip, False when not, None when the model
        cannot tell because a skipped period of the peer may have ended."""
        track = self.phases[peer]
        since = track.active_from
        if since is None or since > cycle:
            return False
        periods = [period for period in track.periods if since <= period[0] + 1 <= cycle]
        if not periods:
            return False
        if track.skip_open:
            return None
        end, clipped, _ = periods[-1]
        if clip == ICODE_MAX or clipped:
            return not clipped

        # The average of a period counts for this rule from the 21st cycle after its end
        counted = [average for finish, _, average in periods if finish + LONE_AVERAGE_DELAY <= cycle]
        if not counted:
            return None
        return counted[-1] >= 1

    def lone_sample(self, cycle, phase, code):
        """Runs of lone clipped samples, judged at every strobe of an active phase."""
        track = self.phases[phase]
        index = self.phase_rail(phase)
        rail = self.rails[index] if index < self.num_rails else None
        active = rail is not None and rail.members.get(phase) == "active"
        if not self.global_regs[REG_DEAD_CFG] & 0x3FF or not active or self.isolated[phase]:
            track.run = None
            return
        lone = False
        if code in (0, ICODE_MAX):
            peers = [p for p, state in rail.members.items() if state == "active" and p != phase]
            sides = [self.peer_side(peer, cycle, code) for peer in peers]
            lone = bool(peers) and (False if False in sides else None if None in sides else True)
        if lone is None:
            track.run = None
            track.dead_open = cycle + 2 * rail.active["PERIOD"]
            self.check.note(f"A @{cycle} phase {phase}: lone clip open, a peer may have skipped")
            return
        if not lone:
            track.run = None
            return
        if track.run is None or track.run[0] != code:
            track.run = (code, cycle)
        elif cycle - track.run[1] >= rail.active["PERIOD"]:
            track.run = None
            due = cycle + DEAD_ISOLATION_DELAY
            self.isolate(phase, FAULT_DEAD, due, due)

    def valley_done(self, cycle, phase, rise):
        track = self.phases[phase]
        limit = rise + self.iadc_latency()
        valley = None
        for strobe, code, _ in reversed(track.samples):
            if strobe < limit:
                valley = (strobe, code)
                break
        track.valleys[rise] = valley

    def current_sample(self, cycle, phase, code):
        track = self.phases[phase]
        zero, gain = self.itrim(phase)
        taken = cycle - self.iadc_latency()
        track.samples.append((cycle, code, zero))
        track.last_strobe = cycle
        self.lone_sample(cycle, phase, code)

        # Peak of a finished pulse
        for period in list(track.waiting):
            if taken > period["fall"]:
                track.waiting.remove(period)
                self.peak_done(cycle, phase, period, code, zero, gain)

        # Overcurrent, judged against the phase in the strobe cycle
        if code > self.phase_regs[phase][0x04]:
            index = self.phase_rail(phase)
            rail = self.rails[index] if index < self.num_rails else self.rails[0]
            min_on = rail.active["PWM_TIMING"] & 0xFF
            if track.high and track.rise is not None and cycle - track.rise >= min_on:
                track.cut = True
            elif not track.high:
                track.oc_hold = cycle
                if track.clock is not None and not track.clock.pulsed:
                    self.drop_clock(phase, "overcurrent before the rise")

    def peak_done(self, cycle, phase, period, code, zero, gain):
        track = self.phases[phase]
        valley = track.valleys.pop(period["rise"], None)
        if valley is None:
            self.check.note(f"A @{cycle} phase {phase}: no valley for the rise at {period['rise']}")
            return
        valley_code = valley[1]
        clipped = valley_code in (0, ICODE_MAX) or code in (0, ICODE_MAX)
        if period["counted"] and not self.isolated[phase] and phase not in self.expect_isolation:
            if not clipped:
                value = current_average(valley_code, code, zero, gain)
                track.average.set(cycle + AVERAGE_EARLIEST, cycle + AVERAGE_LATEST, value)
                flag = int(4 * (valley_code - zero) > code - valley_code)
                track.flag.set(cycle + AVERAGE_EARLIEST, cycle + AVERAGE_LATEST, flag)
            track.skip_open = False
            track.periods.append((cycle, clipped, track.average.last()[0]))

        self.peak_count(cycle, phase, code, valley_code, clipped, period["width"])

    def peak_count(self, cycle, phase, code, valley_code, clipped, width):
        """Ripple rule for a peak strobed in this cycle."""
        track = self.phases[phase]
        dead = self.global_regs[REG_DEAD_CFG]
        ripple = dead & 0x3FF
        if ripple and track.enable and not clipped and width >= max((dead >> 16) & 0xFF, 1):
            if code - valley_code < ripple:
                due = cycle + DEAD_ISOLATION_DELAY
                self.isolate(phase, FAULT_DEAD, due, due)

    def check_iadc_timeouts(self, cycle):
        """Current ADC silence of driving phases, looked at only once the earliest deadline passes."""
        timeout = self.iadc_timeout()
        self.timeout_floor = NEVER
        if not timeout:
            return
        for phase, track in enumerate(self.phases):
            if not track.enable or self.isolated[phase] or phase in self.expect_isolation:
                continue
            # The phase woke one cycle before its enable rose
            wake = None if track.enable_rise is None else track.enable_rise - ENABLE_LAG
            marks = [edge for edge in (track.last_strobe, wake) if edge is not None]
            since = max(marks) if marks else self.reset_cycle
            if cycle - 1 > since + timeout:
                self.isolate(phase, FAULT_IADC_TIMEOUT, since + timeout + 1, since + timeout + 6)
            else:
                self.timeout_floor = min(self.timeout_floor, since + timeout)

    # Power stages

    def pwm_event(self, cycle, phase, high, low, enable):
        check = self.check
        track = self.phases[phase]
        before = self.pwm[phase]
        self.pwm[phase] = (high, low, enable)
        self.pwm_cycle[phase] = cycle
        if (before[0] or before[1]) and not (high or low):
            self.drive_end[phase] = cycle
        label = f"P @{cycle} phase {phase}"
        check.ok(not (high and low), f"{label}: high and low together")
        check.ok(enable or not (high or low), f"{label}: PWM driven with enable low")
        if self.isolated[phase] and (high or low or enable):
            check.ok(False, f"{label}: isolated phase drives ({high} {low} {enable})")
        index = self.phase_rail(phase)
        rail = self.rails[index] if index < self.num_rails else self.rails[0]
        timing = rail.active["PWM_TIMING"]
        min_on = timing & 0xFF
        min_off = (timing >> 8) & 0xFF
        dead = (timing >> 16) & 0x3F
        period = rail.active["PERIOD"]
        if rail.crowbar and high:
            check.ok(False, f"{label}: high during the OV crowbar")

        # Normal modulation, decided from the model's own isolation, crowbar and overcurrent
        normal = (rail.state in (RAIL_SOFT_START, RAIL_RUN) and not rail.crowbar and not self.isolated[phase]
                  and phase not in self.expect_isolation and cycle - rail.state_cycle > 2)
        settled = cycle - rail.last_commit > 2 * period

        # Enable
        if enable and not before[2]:
            track.enable_rise = cycle
            self.timeout_floor = min(self.timeout_floor, cycle - ENABLE_LAG + self.iadc_timeout())
            track.average.clear(0)
            track.flag.clear(0)
            track.skip_open = False
            track.run = None
            track.periods.clear()
            track.waiting = []
            track.valleys = {}
            self.enable_rise_event(cycle, phase, index)
            self.start_clock(cycle, phase, index)
        if before[2] and not enable:
            # A period held off by a crowbar or a fault may end as a skipped one before the enable falls
            if rail.crowbar or rail.state not in (RAIL_SOFT_START, RAIL_RUN):
                self.widen_for_skips(phase, cycle, period, force=True)
            track.enable_fall = cycle
            self.drop_clock(phase)
            self.enable_fall_event(cycle, phase, index)
            if self.isolated[phase] or phase in self.expect_isolation:
                self.later(cycle, self.check_enabled_phase, index, order=3)
        track.enable = enable

        # High side
        if high and not before[0]:
            if track.fall is not None and normal and track.oc_hold is None:
                off_time = cycle - track.fall
                check.ok(off_time >= min_off, f"{label}: off time {off_time} below MIN_OFF {min_off}")
            # Only a low side that was on in this off time hands over to the rise
            low_on = (track.low_fall is not None and track.fall is not None and track.low_fall > track.fall
                      and (track.enable_rise is None or track.low_fall > track.enable_rise)
                      and cycle - track.low_fall < period)
            if low_on and normal and settled and track.oc_hold is None:
                gap = cycle - track.low_fall
                check.ok(gap == dead, f"{label}: rise {gap} cycles after the low side, DEAD {dead}")
            if track.rise is not None and rail.state in (RAIL_SOFT_START, RAIL_RUN):
                gap = cycle - track.rise
                check.ok(gap >= (3 * min(period, self.prev_period(rail))) // 8,
                         f"{label}: two rises {gap} cycles apart, P {period}")

            # Skipped periods since the last rise or since the enable rose, the first pulse included
            if rail.state in (RAIL_SOFT_START, RAIL_RUN):
                self.widen_for_skips(phase, cycle, period)
            track.rise = cycle
            track.cut = False
            track.oc_hold = None
            self.clock_rise(cycle, phase)
            if index < self.num_rails and rail.members.get(phase) == "waking":
                rail.members[phase] = "active"
            self.later(cycle + self.iadc_latency(), self.valley_done, phase, cycle, order=1)
        if before[0] and not high:
            track.fall = cycle
            if track.rise is not None:
                width = cycle - track.rise
                forced = not normal or track.cut or not enable or low
                if not forced:
                    check.ok(width >= min_on, f"{label}: pulse of {width} below MIN_ON {min_on}")
                    self.check_width(cycle, phase, rail, width)
                track.waiting = [{"rise": track.rise, "fall": cycle, "width": width,
                                  "counted": bool(enable) and not self.isolated[phase]}]
                self.clock_fall(cycle, phase, forced)
            if low:
                check.ok(False, f"{label}: high to low without dead time")

        # Low side
        if low and not before[1]:
            if rail.state == RAIL_SOFT_START and not rail.crowbar and self.rising(rail, cycle - 1):
                check.ok(False, f"{label}: low side driven while the soft start ramps up")
            run_long = rail.run_cycle is not None and cycle - rail.run_cycle > 2 * period
            # The first normal period after a release turns its low side on at its first count
            if rail.released_from is not None and cycle - rail.released_from <= 2 * period:
                run_long = False

            # A low side that was on and off again since the fall starts a period after a skip
            after_skip = track.low_fall is not None and track.fall is not None and track.low_fall > track.fall
            if track.fall is not None and normal and settled and run_long and not track.cut and not after_skip:
                gap = cycle - track.fall
                if gap < period:
                    check.ok(gap == dead, f"{label}: low side {gap} cycles after the fall, DEAD {dead}")
        if before[1] and not low:
            track.low_fall = cycle
        track.high = high
        track.low = low

    def rising(self, rail, cycle):
        """Soft start before its first sample, or with the target below the committed one, until a
        discharged sample releases the low side. A legal VIN_GAIN has no hold-off."""
        if rail.released_from is not None and cycle >= rail.released_from:
            return False
        if self.preset_mode_near(rail, cycle):
            return False
        if rail.slew is None:
            return True
        self.slew_advance(rail, cycle)
        return rail.slew[0] < rail.active["VTARGET"] << 16

    def preset_mode_near(self, rail, cycle):
        """A legal VIN_GAIN active in the cycle or in the period before it, within this soft
        start. The modulators read the mode at each phase's own period start, which the model does
        not place, so a period that may have begun under a non-zero VIN_GAIN is not judged."""
        reach = max(cycle - PERIOD_MAX - 2, rail.state_cycle - 1)
        regs = rail.commits_before(reach)
        if legal_gain(regs["FEEDFORWARD"] & 0xFFFF):
            return True
        return any(legal_gain(values["FEEDFORWARD"] & 0xFFFF) for moved, values in rail.commits if reach < moved <= cycle)

    def enable_rise_event(self, cycle, phase, index):
        if index >= self.num_rails:
            return
        rail = self.rails[index]
        if phase in rail.members or rail.crowbar:
            return
        if rail.undecided and rail.undecided[0] == "add":
            rail.members[phase] = "waking"
            wake = ((rail.active["PHASE_CTRL"] >> 16) & 0xFF) * 16
            self.later(rail.undecided[1] + wake, self.wake_done, index, phase, rail.undecided[1])
            self.set_count(index, rail.undecided[1] + 1, cycle)
            rail.above = rail.below = (0, 0)
            rail.undecided = None
            return
        self.check.ok(False, f"P @{cycle} phase {phase}: enable raised, but the model keeps the phase unused")

    def check_enabled_phase(self, cycle, index):
        """A regulating rail with a healthy phase has a stage enable high in every cycle, the cycle
        in which an isolated phase drops its enable included."""
        if index >= self.num_rails:
            return
        rail = self.rails[index]
        if rail.state not in (RAIL_SOFT_START, RAIL_RUN) or rail.crowbar or rail.prot != PROT_NORMAL:
            return
        phases = self.rail_phases(index)
        if not any(not self.isolated[p] and p not in self.expect_isolation for p in phases):
            return
        self.check.ok(any(self.pwm[p][2] for p in phases),
                      f"P @{cycle} rail {index}: no phase has its stage enable high after an isolation")

    def enable_fall_event(self, cycle, phase, index):
        if index >= self.num_rails:
            return
        rail = self.rails[index]
        state = rail.members.get(phase)
        if state is None:
            return

        # After a hiccup of one cycle the enable still follows the fault of the cycle before, and
        # the soft start raises it again
        if self.status_at(rail, cycle - 1)[0] not in (RAIL_SOFT_START, RAIL_RUN):
            return
        self.phases[phase].active_from = None
        if state == "shedding" or rail.state not in (RAIL_SOFT_START, RAIL_RUN) or rail.crowbar:
            del rail.members[phase]
            self.set_driving(index, cycle - 1, cycle + 2)
            return
        undecided = getattr(rail, "undecided", None)
        if undecided and undecided[0] == "shed":
            del rail.members[phase]
            self.set_count(index, undecided[1] + 1, cycle)
            self.set_driving(index, cycle - 1, cycle + 2)
            rail.undecided = None
            return
        if self.phases[phase].dead_open >= cycle - DEAD_ISOLATION_DELAY - ENABLE_LAG:
            self.check.note(f"P @{cycle} phase {phase}: isolated while the lone-clip rule was open, accepted")
            self.isolated[phase] = True
            self.phases[phase].cause = FAULT_DEAD
            self.add_record(cycle, FAULT_DEAD, index, phase)
            self.remove_phase(phase, cycle - 4, cycle + 1)
            return
        self.check.ok(False, f"P @{cycle} phase {phase}: enable dropped while the model has it {state}")
        del rail.members[phase]
        self.set_count(index, cycle - 4, cycle)
        self.set_driving(index, cycle - 4, cycle + 1)

    def prev_period(self, rail):
        if len(rail.commits) >= 2:
            return rail.commits[-2][1]["PERIOD"]
        return rail.initial_active["PERIOD"]

    def check_width(self, cycle, phase, rail, width):
        """A pulse lies within the on-times that were in force during its period."""
        track = self.phases[phase]
        period = rail.active["PERIOD"]
        window_start = track.rise - period
        ontimes = [t for c, _, t, _ in rail.duties if window_start <= c <= cycle]
        earlier = [t for c, _, t, _ in rail.duties if c < window_start]
        if earlier:
            ontimes.append(earlier[-1])
        if not ontimes or rail.commits and rail.commits[-1][0] > window_start - period:
            return
        share = rail.active["SHARE"]
        bound = (share >> 16) & 0xFFF if (share >> 28) & 1 else 0
        timing = rail.active["PWM_TIMING"]
        min_on = timing & 0xFF
        min_off = (timing >> 8) & 0xFF
        longest = period + (period >> 2)
        low = max(min((min(ontimes) - bound) >> 4, longest - min_off), min_on)
        high = max(min(((max(ontimes) + bound) >> 4) + 1, longest - min_off), min_on)
        self.check.ok(low <= width <= high, f"P @{cycle} phase {phase}: width {width} outside "
                      f"{low}..{high} from on-times {min(ontimes)}..{max(ontimes)}")

    def stage_fault_event(self, cycle, phase, fault):
        self.stage_fault[phase] = fault
        if fault:
            self.isolate(phase, FAULT_STAGE, cycle + 1, cycle + 5)

    # Register reads of the current path

    def check_telem_current(self, cycle, index, data):
        low, high = self.rails[index].telem_current.at(cycle - 1)
        value = to_signed(data & 0xFFFFFF, 24)
        self.check.ok(data >> 24 == 0 and low <= value <= high,
                      f"R @{cycle} rail {index} TELEM_I {value}, expected {low}..{high}")

    def check_phase_current(self, cycle, phase, data):
        track = self.phases[phase]
        if track.enable and not self.isolated[phase]:
            self.widen_for_skips(phase, cycle, self.rails[min(self.phase_rail(phase), self.num_rails - 1)].active["PERIOD"])
        low, high = track.average.at(cycle - 1)
        value = to_signed(data & 0xFFFF, 16)
        self.check.ok(data >> 16 == 0 and low <= value <= high,
                      f"R @{cycle} phase {phase} CURRENT {value}, expected {low}..{high}")

    def check_phase_status(self, cycle, phase, data):
        track = self.phases[phase]
        word = cycle - 1
        state = data & 0x7
        label = f"R @{cycle} phase {phase} PH_STATUS 0x{data:x}"
        self.check.ok(data & ~0xF7 == 0, f"{label}: reserved bits set")
        if self.isolation_near(word) or any(edge is not None and abs(edge - word) <= 3 + ENABLE_LAG
                                            for edge in (track.enable_rise, track.enable_fall)):
            self.check.note(f"{label}: state changes around the read, not judged")
            return
        index = min(self.phase_rail(phase), self.num_rails - 1)
        members = self.rails[index].members
        changed = members.changed.get(phase)
        if self.isolated[phase]:
            self.check.ok(state == 4 and (data >> 4) & 0xF == track.cause,
                          f"{label}: expected isolated with cause {track.cause}")
        elif changed is not None and word - 4 <= changed <= word + 1:
            self.check.note(f"{label}: phase state changes around the read, not judged")
        elif phase in members:
            expected = {"waking": 1, "active": 2, "shedding": 3}[members[phase]]
            self.check.ok(state == expected, f"{label}: expected {members[phase]}")
        else:
            self.check.ok(state == 0 or (state in (1, 2, 3) and track.enable),
                          f"{label}: expected off")

    def advance(self, cycle):
        """Deferred model steps and checks that fall due before the given cycle."""
        while self.queue and self.queue[0][0] < cycle:
            due, _, _, action, args = heapq.heappop(self.queue)
            self.now = due
            action(due, *args)
        if cycle > self.timeout_floor:
            self.check_iadc_timeouts(cycle + 1)
        for phase, (due, enable) in list(self.member_due.items()):
            if self.phases[phase].enable == enable or self.isolated[phase]:
                del self.member_due[phase]
            elif cycle > due:
                word = "raised" if enable else "dropped"
                self.check.ok(False, f"P @{due} phase {phase}: enable not {word} after the model's "
                              f"{'add' if enable else 'shed'}")
                del self.member_due[phase]
        for phase, (earliest, latest, cause) in list(self.expect_isolation.items()):
            high, low, enable = self.pwm[phase]
            fall = self.phases[phase].enable_fall
            stopped = not (high or low) and self.drive_end[phase] <= latest
            disabled = not enable and (fall is None or fall <= latest + ENABLE_LAG)
            if stopped and disabled:
                self.isolated[phase] = True
                del self.expect_isolation[phase]
            elif cycle > latest + ENABLE_LAG:
                self.check.ok(False, f"isolation @{earliest} phase {phase} cause {cause}: "
                              f"{self.pwm[phase]} at {cycle}, PWM due off by {latest} and the enable by "
                              f"{latest + ENABLE_LAG}")
                self.isolated[phase] = True
                del self.expect_isolation[phase]
        self.last_cycle = cycle

    def count_line(self, cycle, index, count):
        """The traced active count only aligns the model, a value outside its range is reported."""
        rail = self.rails[index]
        low, high = rail.count.at(cycle)

        # A stage fault acts up to 4 cycles after its flag, so an update of the rail that the
        # model places before the isolation may come first in the design (Power stages)
        if any(self.phase_rail(phase) == index and earliest - 3 <= cycle <= latest + 1
               for phase, (earliest, latest, _) in self.expect_isolation.items()):
            high += 1
        if rail.state in (RAIL_SOFT_START, RAIL_RUN) and not low <= count <= high:
            self.check.ok(False, f"N @{cycle} rail {index}: active count {count}, model {low}..{high}")

    def finish(self, end):
        """Samples still in flight at a reset or at the end of the trace are dropped, and the
        predicted rail states and commits of the segment are compared with their trace lines."""
        for index, rail in enumerate(self.rails):
            for sample in rail.pending:
                if not sample.optional and end - sample.raw_cycle > LATENCY_LIMIT:
                    self.check.ok(False, f"E @{sample.entry} rail {index}: sample produced no duty")
            for cycle in sorted(c for c in rail.trimmed if c <= end - SENSE_CYCLES):
                self.check.ok(False, f"E @{cycle} rail {index}: trimmed sample traced with no accepted strobe")
            for cycle in sorted(c for c in rail.traced_current if c <= end):
                self.check.ok(False, f"I @{cycle} rail {index}: rail current traced with no boundary 4 cycles "
                              f"earlier")
            states = [(c, v) for c, v in self.segment.get(("S", index), ()) if c <= end]
            predicted = [p for p in rail.predicted_states if p[0] <= end]
            self.compare_events(f"S rail {index}", predicted, states, STATE_NAMES)
            commits = [(c, 1) for c, _ in self.segment.get(("C", index), ()) if c <= end]
            predicted = [p + (1,) for p in rail.predicted_commits if p[0] <= end]
            self.compare_events(f"C rail {index}", predicted, commits, None)

    def compare_events(self, label, predicted, traced, names):
        """Predicted (earliest, latest, value) against traced (cycle, value), in order."""
        def name(value):
            return names[value] if names and 0 <= value < len(names) else str(value)

        first, second = 0, 0
        while first < len(predicted) or second < len(traced):
            if second == len(traced):
                earliest, latest, value = predicted[first]
                self.check.ok(False, f"{label}: expected {name(value)} at {earliest}..{latest}, not traced")
                first += 1
            elif first == len(predicted):
                cycle, value = traced[second]
                self.check.ok(False, f"{label}: traced {name(value)} at {cycle}, not predicted")
                second += 1
            else:
                earliest, latest, value = predicted[first]
                cycle, seen = traced[second]
                following = predicted[first + 1][0] if first + 1 < len(predicted) else NEVER
                if seen == value and earliest <= cycle <= latest:
                    self.check.ok(True, "")
                    first += 1
                    second += 1
                elif seen == value and cycle < following:
                    # The same change at another cycle counts once
                    self.check.ok(False, f"{label}: traced {name(seen)} at {cycle}, expected at {earliest}..{latest}")
                    first += 1
                    second += 1
                elif cycle < earliest or (cycle <= latest and seen != value):
                    self.check.ok(False, f"{label}: traced {name(seen)} at {cycle}, expected "
                                  f"{name(value)} at {earliest}..{latest}")
                    second += 1
                else:
                    self.check.ok(False, f"{label}: expected {name(value)} at {earliest}..{latest}, "
                                  f"traced {name(seen)} at {cycle}")
                    first += 1

    # Replay

    @staticmethod
    def scan(lines, begin):
        """Commit and rail state lines of one reset segment, from a line index on."""
        segment = {}
        for line in lines[begin:]:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "X":
                break
            if fields[0] in ("C", "S"):
                try:
                    cycle, index = int(fields[1]), int(fields[2])
                    value = int(fields[3]) if fields[0] == "S" else 1
                except (IndexError, ValueError):
                    continue
                segment.setdefault((fields[0], index), []).append((cycle, value))
        return segment

    def replay(self, lines):
        self.segment = self.scan(lines, 0)
        for number, line in enumerate(lines, 1):
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            kind = fields[0]
            try:
                cycle = int(fields[1])
                if cycle > self.last_cycle:
                    self.advance(cycle)
                self.now = cycle
                if kind == "A":
                    self.current_sample(cycle, int(fields[2]), int(fields[3]))
                    continue
                values = [int(text, 0) for text in fields[1:]]
            except (IndexError, ValueError):
                self.check.ok(False, f"line {number}: cannot read '{line.strip()}'")
                continue
            if kind == "X":
                self.trace_end = cycle - 1
                self.advance(cycle + 1)
                self.finish(cycle)
                self.reset(cycle)
                self.segment = self.scan(lines, number)
            elif kind == "W":
                self.apb_write(*values)
            elif kind == "R":
                self.apb_read(*values)
            elif kind == "Q":
                self.voltage_request(cycle, values[1])
            elif kind == "V":
                self.voltage_answer(cycle, values[1])
                self.later(cycle, self.voltage_strobe, values[1], values[2])
            elif kind == "E":
                self.rails[values[1]].trimmed[cycle] = (values[2], values[3])
            elif kind == "I":
                self.rails[values[1]].traced_current[cycle] = to_signed(values[2], RAIL_CUR_W)
            elif kind == "D":
                self.duty(cycle, values[1], values[2])
            elif kind in ("C", "S"):
                # Compared with the model's own prediction at the end of the segment
                pass
            elif kind == "N":
                self.count_line(cycle, values[1], values[2])
            elif kind == "P":
                self.pwm_event(cycle, *values[1:])
            elif kind == "G":
                self.stage_fault_event(cycle, values[1], values[2])
            else:
                self.check.ok(False, f"line {number}: unknown event {kind}")
        # Nothing is traced after the end, so silence and late isolations there are not judged
        end = self.last_cycle
        self.trace_end = end
        self.timeout_floor = NEVER
        self.expect_isolation = {p: due for p, due in self.expect_isolation.items() if due[1] <= end}
        self.member_due = {p: due for p, due in self.member_due.items() if due[0] <= end}
        self.advance(end + 100)
        self.finish(end)
        return self.check


def latency_summary(model):
    """Duty count and sense-to-duty latency range of each rail."""
    lines = []
    for index, rail in enumerate(model.rails):
        if not rail.duties:
            continue
        table = np.array(rail.duties, dtype=np.int64)
        latency = table[:, 3]
        lines.append(f"rail {index}: {len(table)} duties, latency {latency.min()} to {latency.max()} cycles, "
                     f"duty {table[:, 1].min()} to {table[:, 1].max()}")
    return lines
