"""Neckar-VR transaction-level reference model."""

from collections import deque
from dataclasses import dataclass, field

import numpy as np

# Build and formats
MAX_RAILS = 2
MAX_PHASES = 12
VCODE_MAX = 4095
COEF_W = 24
NUM_COEFS = 7
ERR_SHIFT = 16
DUTY_SHIFT = 14
LATENCY_LIMIT = 40
SENSE_CYCLES = 4
PERIOD_MIN = 300
PERIOD_MAX = 1500

# Compensator timing assumed from the sample hold rule
BUSY_CYCLES = 18
BUSY_MIN = 14
BUSY_MAX = 22
DROOP_SETTLE = 4

# Rail and phase states
RAIL_OFF = 0
RAIL_SOFT_START = 1
RAIL_RUN = 2
RAIL_FAULT = 3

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


def ontime_of(duty, period):
    return (duty * period) >> 12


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
    error: int
    partial: int
    output: int
    history: int
    boost: int
    duty: int
    ontime: int


class CompensatorRail:
    """Bit-exact filter state of one rail."""

    def __init__(self):
        self.clear()

    def clear(self):
        self.errors = [0, 0, 0]
        self.outputs = [0, 0, 0]

    def copy(self):
        other = CompensatorRail()
        other.errors = list(self.errors)
        other.outputs = list(self.outputs)
        return other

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

    def step(self, error, coefs, cfg):
        """Run one sample with the seven coefficients of its output."""
        error = sat(error, 16)
        partial = self.partial(coefs)
        output = sat(partial + round20(coefs[0] * (error << ERR_SHIFT)), 32)
        history = min(max(output, cfg.dmin << DUTY_SHIFT), cfg.dmax << DUTY_SHIFT)

        boost = 0
        if cfg.boost_enable and abs(error) > cfg.boost_threshold:
            boost = (abs(error) - cfg.boost_threshold) << cfg.boost_shift
            boost = boost if error > 0 else -boost
        duty = min(max((history >> DUTY_SHIFT) + boost, cfg.dmin), cfg.dmax)

        self.errors = [error] + self.errors[:2]
        self.outputs = [history] + self.outputs[:2]
        return CompResult(error, partial, output, history, boost, duty, ontime_of(duty, cfg.period))


def slew_step(target, committed, rate):
    """One cycle of the 12.16 slewed target."""
    goal = committed << 16
    if rate == 0:
        return goal
    if target < goal:
        return min(target + rate, goal)
    return max(target - rate, goal)


# Trace replay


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
    droop: int
    banks: list
    config: CompConfig
    replaced: bool = False
    optional: bool = False


class RailModel:
    """State of one rail as seen by the trace replay."""

    def __init__(self):
        self.shadow = {spec[0]: spec[3] for spec in RAIL_REGS.values() if spec[1] == "S"}
        self.active = dict(self.shadow)
        self.initial_active = dict(self.active)
        self.direct = {"CTRL": 0, "VADC_TIMEOUT": 0x80, "HICCUP": 0x40, "TELEM_CFG": 4}
        self.coef = [[0] * NUM_COEFS, [0] * NUM_COEFS]
        self.commit_request = None
        self.write_commit = None
        self.commits = []
        self.above = 0
        self.below = 0
        self.count_expect = None
        self.state = RAIL_OFF
        self.state_cycle = 0
        self.comp = CompensatorRail()
        self.droop = 0
        self.droop_old = 0
        self.droop_cycle = -100
        self.next_banks = [0]
        self.free_at = -1000
        self.held = None
        self.pending = deque()
        self.overrun = 0
        self.overrun_certain = True
        self.swap = None
        self.last_commit = -1000
        self.slew = None
        self.last_start = -1000
        self.uv_run = 0
        self.window_ov = self.active["OV"] & 0xFFF
        self.window_uv = self.active["UV"] & 0xFFF
        self.window_wide = False
        self.crowbar = False
        self.ov_seen = None
        self.uv_seen = None
        self.duties = []

    def commit_pending(self, cycle):
        return self.commit_request is not None and cycle > self.commit_request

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


class TraceModel:
    """Replays a trace of the top-level testbench and checks it against the specification."""

    def __init__(self, num_rails=2, num_phases=12, check=None):
        self.num_rails = num_rails
        self.num_phases = num_phases
        self.check = check or Check()
        self.reset(0)

    # State

    def reset(self, cycle):
        self.rails = [RailModel() for _ in range(self.num_rails)]
        self.global_regs = {
            REG_IRQ_MASK: 0,
            REG_PHASE_ASSIGN: (1 << self.num_phases) - 1,
            REG_PHASE_RAIL: 0,
            REG_IADC_CFG: 0x4000,
            REG_DEAD_CFG: 0,
        }
        self.phase_regs = [{off: spec[3] for off, spec in PHASE_REGS.items() if spec[1] == "RW"}
                           for _ in range(self.num_phases)]
        self.isolated = [False] * self.num_phases
        self.isolated_cycle = [None] * self.num_phases
        self.stage_fault = [0] * self.num_phases
        self.stage_fault_cycle = [None] * self.num_phases
        self.pwm = [(0, 0, 0)] * self.num_phases
        self.pwm_cycle = [0] * self.num_phases
        self.pulses = [[] for _ in range(self.num_phases)]
        self.rise = [None] * self.num_phases
        self.fall = [None] * self.num_phases
        self.low_fall = [None] * self.num_phases
        self.expect_isolation = {}
        self.active_count = [0] * self.num_rails
        self.expected_records = []
        self.isolation_unknown = False
        self.driven = False
        self.time_offset = None
        self.reset_cycle = cycle
        self.last_cycle = cycle

    # Address decode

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
        if bank == rail.active_bank():
            return True, abs(cycle - rail.last_commit) > 1
        if rail.commit_pending(cycle) and (rail.shadow["BANK"] & 1) != rail.active_bank():
            return True, cycle - rail.commit_request > 1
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
                    if not self.stage_fault[phase]:
                        self.isolated[phase] = False
                        self.expect_isolation.pop(phase, None)
        elif offset == REG_IRQ_MASK:
            self.global_regs[offset] = ((self.global_regs[offset] & ~mask) | (data & mask)) & 0xFFF
        elif offset == REG_IADC_CFG:
            self.global_regs[offset] = ((self.global_regs[offset] & ~mask) | (data & mask)) & 0xFF0F
        elif offset == REG_DEAD_CFG:
            self.global_regs[offset] = ((self.global_regs[offset] & ~mask) | (data & mask)) & 0xFF03FF
            # The model does not predict dead-phase isolations, so healthy counts go unchecked
            if self.global_regs[offset] & 0x3FF:
                self.isolation_unknown = True

    def rail_write(self, cycle, rail, index, offset, data, mask, err):
        name, access, wmask, _ = RAIL_REGS[offset]
        check = self.check
        label = f"W @{cycle} rail {index} {name}"
        if access == "RO":
            check.ok(err == 1, f"{label}: read-only, expected PSLVERR, seen {err}")
            return
        if access == "S":
            new = ((rail.shadow[name] & ~mask) | (data & mask)) & wmask
            pending = rail.commit_pending(cycle)
            edge = rail.commit_request is not None and cycle - rail.commit_request <= 1
            refuse = pending
            if name == "PERIOD" and not (PERIOD_MIN <= new <= PERIOD_MAX):
                refuse = True
                edge = False
            if not edge:
                check.ok(err == int(refuse), f"{label} 0x{data:x}: expected PSLVERR {int(refuse)}, seen {err}")
            if not err:
                rail.shadow[name] = new
            return
        if name == "CTRL":
            enable_before = rail.direct["CTRL"] & 1
            new = ((rail.direct["CTRL"] & ~mask) | (data & mask)) & wmask
            sets_enable = (new & 1) and not enable_before
            refuse = bool(sets_enable) and self.healthy_assigned(index) == 0
            if sets_enable and self.isolation_unknown:
                check.note(f"{label}: healthy count unknown after dead-phase checks, refusal not judged")
            else:
                check.ok(err == int(refuse), f"{label} 0x{data:x}: expected PSLVERR {int(refuse)}, seen {err}")
            if err:
                return
            rail.direct["CTRL"] = new
            if (data & mask) >> 8 & 1 and rail.state == RAIL_OFF:
                # An off rail takes its shadow at the edge that ends the write
                self.commit(cycle + 1, index)
                rail.write_commit = cycle + 1
            elif (data & mask) >> 8 & 1 and rail.commit_request is None:
                rail.commit_request = cycle
            if enable_before and not (new & 1) and rail.commit_request is not None:
                rail.commit_request = cycle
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
                self.time_offset = data - cycle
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
                pending = int(rail.commit_request is not None)
                expected = rail.direct["CTRL"] | (pending << 8)
                if rail.commit_request is not None and cycle - rail.commit_request <= 1:
                    expected = None
            elif access == "RW":
                expected = rail.direct[name]
            elif name == "OVERRUN" and rail.overrun_certain:
                expected = rail.overrun
        elif kind == "coef":
            bank, coef_index = offset
            expected = self.rails[index].coef[bank][coef_index] & 0xFFFFFFFF
        else:
            name, access, _, _ = PHASE_REGS[offset]
            if access == "RW":
                expected = self.phase_regs[index][offset]
            elif name == "TRIM":
                self.check_trim(cycle, index, data)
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
        if self.isolation_unknown or self.driven:
            # Current ADC timeouts and dead phases are not predicted, so they can only lower the count
            self.check.ok((data >> 24) & 0xF <= healthy, f"{label}: healthy count, expected {healthy} at most")
        else:
            self.check.ok((data >> 24) & 0xF == healthy, f"{label}: healthy count, expected {healthy}")
        self.check.ok(data & 0xF000F0C8 == 0, f"{label}: reserved bits set")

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
        if code in (FAULT_STAGE, FAULT_OV, FAULT_UV):
            self.check.ok(False, f"{label}: no such fault was seen")
        else:
            self.check.note(f"{label}: not predicted by the model, accepted")

    # Rail events

    def logged_commit(self, cycle, index):
        rail = self.rails[index]
        if rail.commit_request is None and rail.write_commit == cycle:
            return
        self.commit(cycle, index)

    def commit(self, cycle, index):
        rail = self.rails[index]
        old_bank = rail.active_bank()
        rail.active = dict(rail.shadow)
        rail.commits.append((cycle, dict(rail.active)))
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

    def state_change(self, cycle, index, state):
        rail = self.rails[index]
        previous = rail.state
        rail.state = state
        rail.state_cycle = cycle
        self.driven = self.driven or state != RAIL_OFF
        if state in (RAIL_OFF, RAIL_FAULT) or (state == RAIL_SOFT_START and previous != RAIL_SOFT_START):
            for sample in rail.pending:
                sample.optional = True
            rail.held = None
        if state == RAIL_SOFT_START and previous in (RAIL_OFF, RAIL_FAULT):
            rail.comp.clear()
            rail.droop = 0
            rail.droop_old = 0
            rail.droop_cycle = -100
            rail.next_banks = [rail.bank_at(cycle)]
            rail.free_at = cycle
            rail.slew = (0, cycle)
            rail.uv_run = 0
        if state in (RAIL_OFF, RAIL_FAULT):
            rail.slew = None
        if state == RAIL_FAULT:
            rail.comp.clear()
            if rail.ov_seen is not None:
                rail.crowbar = True
        if state == RAIL_OFF:
            rail.crowbar = False
            rail.window_ov = rail.active["OV"] & 0xFFF
            rail.window_uv = rail.active["UV"] & 0xFFF
            rail.window_wide = False
            if rail.commit_request is not None:
                rail.commit_request = None
        if state in (RAIL_OFF, RAIL_FAULT):
            rail.ov_seen = None
            rail.uv_seen = None
        if state == RAIL_SOFT_START:
            rail.crowbar = False

    def rail_current(self, cycle, index, current):
        rail = self.rails[index]
        rail.droop_old = rail.droop
        rail.droop = droop_codes(rail.active["DROOP"], current)
        rail.droop_cycle = cycle
        self.phase_rule(cycle, index, current)

    def sample(self, cycle, index, value, target, raw_values):
        rail = self.rails[index]
        check = self.check

        # Trim
        # Which of the four sense cycles reads the active VTRIM is left open, so a commit inside
        # that window allows the trim before or after it.
        if raw_values:
            trims = set()
            for regs in (rail.commits_before(cycle - SENSE_CYCLES), rail.active):
                trim = regs["VTRIM"]
                trims.add(trim_voltage(raw_values[-1], to_signed(trim & 0xFFF, 12), trim >> 16))
            check.ok(value in trims, f"E @{cycle} rail {index}: trimmed {value}, expected "
                     f"{sorted(trims)} from raw {raw_values[-1]}")
        else:
            check.ok(False, f"E @{cycle} rail {index}: no V strobe {SENSE_CYCLES} cycles earlier")

        self.check_window(cycle, index, value)
        if rail.crowbar and value <= (rail.active["OV"] >> 16) & 0xFFF:
            rail.crowbar = False

        # A sample in the cycle of a state change may or may not reach the filter
        edge = cycle == rail.state_cycle
        if rail.state not in (RAIL_SOFT_START, RAIL_RUN) and not edge:
            return
        if edge:
            check.note(f"E @{cycle} rail {index}: sample in the cycle of a state change")

        # Droop in force at hand-over
        droop = rail.droop if cycle - rail.droop_cycle >= DROOP_SETTLE else rail.droop_old

        # Hold rule
        start = cycle
        if rail.held is not None and not rail.held.replaced and cycle < rail.held.start:
            # The held sample is replaced and this one takes its place
            rail.held.replaced = True
            rail.overrun += 1
            rail.pending.remove(rail.held)
            start = rail.held.start
            rail.free_at = start
            rail.next_banks = rail.held.banks
            if start - cycle < BUSY_MAX - BUSY_CYCLES:
                rail.overrun_certain = False
                check.note(f"E @{cycle} rail {index}: replacement uncertain, {start - cycle} cycles before start")
        if cycle < rail.free_at:
            start = rail.free_at
            uncertain = rail.free_at - cycle < BUSY_MAX - BUSY_CYCLES
            if uncertain:
                rail.overrun_certain = False
                check.note(f"E @{cycle} rail {index}: hold uncertain, {rail.free_at - cycle} cycles before free")
        elif cycle - rail.last_start < BUSY_MAX:
            rail.overrun_certain = False
            check.note(f"E @{cycle} rail {index}: {cycle - rail.last_start} cycles after the previous "
                       f"start, hold uncertain")

        target = self.model_target(cycle, index, target)
        sample = Sample(cycle - SENSE_CYCLES, cycle, start, value, target, droop, rail.next_banks,
                        rail.cfg_at(cycle), optional=edge)
        if start > cycle:
            rail.held = sample
        else:
            rail.held = None
        rail.pending.append(sample)
        rail.last_start = start
        rail.free_at = start + BUSY_CYCLES

        # Bank for the next output
        banks = [rail.bank_at(start)]
        if start > cycle:
            # The busy time is only known to be about 18 cycles, so a held sample may start a few
            # cycles either side of our estimate. A bank commit in that spread allows both banks.
            for commit_cycle, regs in rail.commits:
                if abs(commit_cycle - start) <= BUSY_MAX - BUSY_MIN and (regs["BANK"] & 1) not in banks:
                    banks.append(regs["BANK"] & 1)
        rail.next_banks = banks
        if rail.swap == "committed":
            rail.swap = "started"
            sample.ends_swap = True

    def slew_advance(self, rail, cycle):
        """Move the slewed target up to a cycle."""
        if rail.slew is None:
            return
        frac, at = rail.slew
        steps = cycle - at
        if steps <= 0:
            return
        rate = rail.active["SLEW"]
        goal = rail.active["VTARGET"] << 16
        if rate == 0 or abs(goal - frac) <= rate * steps:
            frac = goal
        elif frac < goal:
            frac += rate * steps
        else:
            frac -= rate * steps
        rail.slew = (frac, cycle)

    def slew_commit(self, cycle, rail):
        previous = rail.commits[-2][1] if len(rail.commits) >= 2 else rail.initial_active
        saved = rail.active
        rail.active = previous
        self.slew_advance(rail, cycle)
        rail.active = saved

    def model_target(self, cycle, index, target):
        """Integer part of the slewed target in a cycle, checked against the trace."""
        rail = self.rails[index]
        if rail.slew is None:
            return target
        self.slew_advance(rail, cycle)
        expected = rail.slew[0] >> 16
        if not self.check.ok(expected == target, f"E @{cycle} rail {index}: slewed target {target}, "
                             f"expected {expected}"):
            rail.slew = None
        return expected

    def check_window(self, cycle, index, value):
        rail = self.rails[index]
        if rail.state not in (RAIL_SOFT_START, RAIL_RUN):
            return
        ov_new = rail.active["OV"] & 0xFFF
        uv_new = rail.active["UV"] & 0xFFF
        ov_low = min(ov_new, rail.window_ov)
        ov_high = max(ov_new, rail.window_ov)
        if value > ov_high and rail.ov_seen is None:
            rail.ov_seen = cycle
            self.add_record(cycle, FAULT_OV, index, 0)
        elif value > ov_low:
            self.check.note(f"E @{cycle} rail {index}: {value} between OV codes {ov_low} and {ov_high}")
        uv_count = max((rail.active["UV"] >> 16) & 0xFF, 1)
        if rail.state == RAIL_RUN:
            if value < min(uv_new, rail.window_uv):
                rail.uv_run += 1
                if rail.uv_run >= uv_count and rail.uv_seen is None and rail.ov_seen is None:
                    rail.uv_seen = cycle
                    self.add_record(cycle, FAULT_UV, index, 0)
            elif value >= max(uv_new, rail.window_uv):
                rail.uv_run = 0
        target = rail.active["VTARGET"]
        self.slew_advance(rail, cycle)
        slew_done = rail.slew is not None and rail.slew[0] == target << 16
        if rail.window_wide and uv_new <= value <= ov_new and slew_done:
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

        candidates = []
        error = sat(sample.target - sample.droop - sample.value, 16)
        for bank in sample.banks:
            trial = rail.comp.copy()
            result = trial.step(error, rail.coef[bank], sample.config)
            candidates.append((result, trial, bank))
        match = [c for c in candidates if c[0].duty == value]
        if match:
            result, state, bank = match[0]
            check.ok(True, "")
        else:
            result, state, bank = candidates[0]
            check.ok(False, f"D @{cycle} rail {index}: duty {value}, expected {result.duty} "
                     f"(sample {sample.value} at {sample.entry}, T {sample.target}, D {sample.droop}, "
                     f"e {result.error}, bank {bank}, u {result.output})")
        rail.comp = state
        rail.duties.append((cycle, value, result.ontime, latency))
        if getattr(sample, "ends_swap", False):
            rail.swap = cycle

    # Power stages

    def pwm_event(self, cycle, phase, high, low, enable):
        check = self.check
        before = self.pwm[phase]
        self.pwm[phase] = (high, low, enable)
        label = f"P @{cycle} phase {phase}"
        check.ok(not (high and low), f"{label}: high and low together")
        check.ok(enable or not (high or low), f"{label}: PWM driven with enable low")
        if self.isolated[phase] and (high or low or enable):
            check.ok(False, f"{label}: isolated phase drives ({high} {low} {enable})")
        rail_index = self.phase_rail(phase)
        rail = self.rails[rail_index] if rail_index < self.num_rails else self.rails[0]
        timing = rail.active["PWM_TIMING"]
        min_on = timing & 0xFF
        min_off = (timing >> 8) & 0xFF
        dead = (timing >> 16) & 0x3F
        if rail.crowbar and high:
            check.ok(False, f"{label}: high during the OV crowbar")

        # Edges
        if high and not before[0]:
            if self.low_fall[phase] is not None and rail.state in (RAIL_SOFT_START, RAIL_RUN):
                gap = cycle - self.low_fall[phase]
                check.ok(gap >= dead, f"{label}: rise {gap} cycles after the low side, dead time {dead}")
            if self.fall[phase] is not None:
                off_time = cycle - self.fall[phase]
                check.ok(off_time >= min_off, f"{label}: off time {off_time} below MIN_OFF {min_off}")
            previous = self.rise[phase]
            if previous is not None and rail.state in (RAIL_SOFT_START, RAIL_RUN):
                gap = cycle - previous
                period = rail.active["PERIOD"]
                check.ok(gap >= (3 * min(period, self.prev_period(rail))) // 8,
                         f"{label}: two rises {gap} cycles apart, P {period}")
            self.rise[phase] = cycle
        if before[0] and not high:
            self.fall[phase] = cycle
            if self.rise[phase] is not None:
                width = cycle - self.rise[phase]
                forced = not enable or low or self.isolated[phase] or rail.state not in (RAIL_SOFT_START, RAIL_RUN)
                if not forced:
                    check.ok(width >= min_on, f"{label}: pulse of {width} below MIN_ON {min_on}")
                    # Overcurrent cuts are not predicted, so with a limit below full scale only the
                    # upper width bound holds
                    cut = self.phase_regs[phase][0x04] < 0x3FF
                    self.check_width(cycle, phase, rail, width, cut)
            if low:
                check.ok(False, f"{label}: high to low without dead time")
        if low and not before[1]:
            if self.fall[phase] is not None and rail.state in (RAIL_SOFT_START, RAIL_RUN) and not rail.crowbar:
                gap = cycle - self.fall[phase]
                check.ok(gap >= dead, f"{label}: low side {gap} cycles after the fall, dead time {dead}")
        if before[1] and not low:
            self.low_fall[phase] = cycle
        self.pwm_cycle[phase] = cycle

    def prev_period(self, rail):
        if len(rail.commits) >= 2:
            return rail.commits[-2][1]["PERIOD"]
        return rail.initial_active["PERIOD"]

    def check_width(self, cycle, phase, rail, width, cut=False):
        """A pulse lies within the on-times that were in force during its period."""
        period = rail.active["PERIOD"]
        window_start = self.rise[phase] - period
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
        low = 0 if cut else low
        self.check.ok(low <= width <= high, f"P @{cycle} phase {phase}: width {width} outside "
                      f"{low}..{high} from on-times {min(ontimes)}..{max(ontimes)}")

    def stage_fault_event(self, cycle, phase, fault):
        self.stage_fault[phase] = fault
        if fault:
            self.stage_fault_cycle[phase] = cycle
            if not self.isolated[phase]:
                self.expect_isolation[phase] = cycle
                rail = self.phase_rail(phase)
                self.add_record(cycle, FAULT_STAGE, rail, phase)

    def count_change(self, cycle, index, count):
        rail = self.rails[index]
        before = self.active_count[index]
        self.active_count[index] = count
        if rail.count_expect is not None:
            direction = rail.count_expect[0]
            if (count - before) * direction > 0:
                self.check.ok(True, "")
                rail.count_expect = None
        rail.above = rail.below = 0

    def advance(self, cycle):
        """Checks that fall due before the given cycle."""
        for phase, start in list(self.expect_isolation.items()):
            if self.pwm[phase] == (0, 0, 0) and self.pwm_cycle[phase] >= start:
                self.isolated[phase] = True
                self.isolated_cycle[phase] = self.pwm_cycle[phase]
                self.check.ok(self.pwm_cycle[phase] - start <= 5,
                              f"G @{start} phase {phase}: isolated after {self.pwm_cycle[phase] - start} cycles")
                del self.expect_isolation[phase]
            elif cycle - start > 5:
                if self.pwm[phase] == (0, 0, 0):
                    self.isolated[phase] = True
                    self.check.ok(True, "")
                else:
                    self.check.ok(False, f"G @{start} phase {phase}: still driving {self.pwm[phase]} "
                                  f"at {cycle}, isolation due within 4 cycles")
                    self.isolated[phase] = True
                del self.expect_isolation[phase]
        for index, rail in enumerate(self.rails):
            for seen, name in ((rail.ov_seen, "OV"), (rail.uv_seen, "UV")):
                if seen is not None and cycle - seen > 6 and rail.state != RAIL_FAULT:
                    self.check.ok(False, f"E @{seen} rail {index}: {name} sample, rail still in state "
                                  f"{rail.state} at {cycle}")
                    rail.ov_seen = None if name == "OV" else rail.ov_seen
                    rail.uv_seen = None if name == "UV" else rail.uv_seen
        self.last_cycle = cycle

    # Phase count rule

    def phase_rule(self, cycle, index, current):
        """Add and shed decisions of one boundary, judged at the next one."""
        rail = self.rails[index]
        if rail.count_expect is not None:
            direction, count, seen = rail.count_expect
            word = "added" if direction > 0 else "shed"
            self.check.ok(False, f"I @{seen} rail {index}: debounce met at N {count}, no phase {word} "
                          f"by the next boundary")
            rail.count_expect = None

        # The boundary that brings a commit or the entry to run may be judged with either
        # setting, so we restart the count there and never expect a decision early.
        regs = rail.commits_before(cycle)
        ctrl = regs["PHASE_CTRL"]
        count = self.active_count[index]
        half = regs["PERIOD"] // 2
        settled = (rail.state == RAIL_RUN and cycle - rail.state_cycle >= half
                   and cycle - rail.last_commit >= half)
        if not settled or not (ctrl >> 24) & 1 or count == 0:
            rail.above = rail.below = 0
            return

        level = regs["PHASE_LEVEL"]
        add_level = level & 0xFFFF
        shed_level = level >> 16
        debounce = max((ctrl >> 8) & 0xFF, 1)
        phase_max = max((ctrl >> 4) & 0xF, 1)
        phase_min = min(max(ctrl & 0xF, 1), phase_max)
        above = current > count * add_level
        below = not above and current < (count - 1) * shed_level
        rail.above = rail.above + 1 if above else 0
        rail.below = rail.below + 1 if below else 0
        if rail.above >= debounce and count < phase_max and self.healthy_assigned(index) > count:
            rail.count_expect = (1, count, cycle)
        elif rail.below >= debounce and count > phase_min:
            rail.count_expect = (-1, count, cycle)

    def finish(self, end):
        """Samples still in flight at a reset or at the end of the trace are dropped."""
        for index, rail in enumerate(self.rails):
            for sample in rail.pending:
                if not sample.optional and end - sample.raw_cycle > LATENCY_LIMIT:
                    self.check.ok(False, f"E @{sample.entry} rail {index}: sample produced no duty")

    # Replay

    def replay(self, lines):
        raw = [deque(maxlen=8) for _ in range(self.num_rails)]
        for number, line in enumerate(lines, 1):
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            kind = fields[0]
            values = [int(text, 0) for text in fields[1:]]
            cycle = values[0]
            self.advance(cycle)
            if kind == "X":
                self.finish(cycle)
                self.reset(cycle)
                raw = [deque(maxlen=8) for _ in range(self.num_rails)]
            elif kind == "W":
                self.apb_write(*values)
            elif kind == "R":
                self.apb_read(*values)
            elif kind == "V":
                raw[values[1]].append((cycle, values[2]))
            elif kind == "E":
                _, index, value, target = values
                codes = [code for c, code in raw[index] if c == cycle - SENSE_CYCLES]
                self.sample(cycle, index, value, target, codes)
            elif kind == "I":
                self.rail_current(cycle, values[1], values[2])
            elif kind == "D":
                self.duty(cycle, values[1], values[2])
            elif kind == "C":
                self.logged_commit(cycle, values[1])
            elif kind == "S":
                self.state_change(cycle, values[1], values[2])
            elif kind == "N":
                self.count_change(cycle, values[1], values[2])
            elif kind == "P":
                self.pwm_event(cycle, *values[1:])
            elif kind == "G":
                self.stage_fault_event(cycle, values[1], values[2])
            else:
                self.check.ok(False, f"line {number}: unknown event {kind}")
        end = self.last_cycle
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
