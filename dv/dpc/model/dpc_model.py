"""Cycle-stepped reference model of nvr_dpc_top."""

# Formats
RATIO_ONE = 65536
RATIO_FLOOR = 1024
CODE_MAX = 255
WARN_RUN_MAX = 15
EVENT_COUNT_MAX = 0xFFFF
SILENCE_MAX = 0xFFFF
MISS_MAX = 255
MASK32 = 0xFFFFFFFF
MASK64 = (1 << 64) - 1
AVG_FRAC = 16
INTEGRATOR_RESET = RATIO_ONE << 16
PUBLISH_DELAY = 128
WINDOW_MIN = 1024
DPC_ID = 0x44500100

# Builds: domains, sensors per domain, events, rails
BUILDS = {"large": (4, 4, 8, 2), "small": (1, 2, 8, 1)}

# Global registers
REG_ID = 0x000
REG_CONFIG = 0x004
REG_CTRL = 0x008
REG_COMMIT = 0x00C
REG_STATUS = 0x010
REG_IRQ_MASK = 0x014
REG_WINDOW = 0x018
REG_RAMP_STEP = 0x01C
REG_RAMP_INTERVAL = 0x020
REG_THROTTLE_RATIO = 0x024
REG_PEAK_RATIO = 0x028
REG_SAFE_RATIO = 0x02C
REG_RATIO_MIN = 0x030
REG_PL1 = 0x034
REG_PL2 = 0x038
REG_TAU = 0x03C
REG_PI_GAIN = 0x040
REG_PI_SHIFT = 0x044
REG_PEAK_ENERGY = 0x048
REG_PEAK_HOLD = 0x04C
REG_TELEM_SCALE = 0x050
REG_TELEM_TIMEOUT = 0x054
REG_SENSOR_TIMEOUT = 0x058
REG_ICC_MAX = 0x060
REG_SENSOR_LOST = 0x070
REG_THROTTLE_COUNT = 0x080
REG_TELEM_DROPPED = 0x084
REG_ENERGY_EST_LO = 0x088
REG_ENERGY_EST_HI = 0x08C
REG_ENERGY_MEAS_LO = 0x090
REG_ENERGY_MEAS_HI = 0x094
REG_WINDOW_COUNT_LO = 0x098
REG_WINDOW_COUNT_HI = 0x09C
REG_CAP_RATIO = 0x0A0
REG_AVG1 = 0x0A4
REG_AVG2 = 0x0A8
REG_MARGIN1 = 0x0AC
REG_MARGIN2 = 0x0B0
REG_WINDOW_EST = 0x0B4
REG_WINDOW_MEAS = 0x0B8

# Domain, sensor and event registers
DOMAIN_BASE = 0x100
DOMAIN_STRIDE = 0x40
DREG_SW_RATIO = 0x00
DREG_LEVELS = 0x04
DREG_EMERG_RATIO = 0x08
DREG_WARN_RATIO = 0x0C
DREG_HOLD = 0x10
DREG_LEAKAGE = 0x14
DREG_RATIO = 0x18
DREG_STATUS = 0x1C
DREG_EMERG_EVENTS = 0x20
DREG_WARN_EVENTS = 0x24
DREG_EDGES_LO = 0x28
DREG_EDGES_HI = 0x2C
SENSOR_CFG_BASE = 0x200
LOWEST_BASE = 0x280
WEIGHT_BASE = 0x300
WEIGHT_STRIDE = 8

# CTRL fields
CTRL_EN = 1 << 0
CTRL_DROOP_EN = 1 << 1
CTRL_CAP_EN = 1 << 2
CTRL_PL1_EN = 1 << 3
CTRL_PL2_EN = 1 << 4
CTRL_PL1_SRC = 1 << 5
CTRL_PL2_SRC = 1 << 6
CTRL_PEAK_CURRENT_EN = 1 << 7
CTRL_PEAK_ENERGY_EN = 1 << 8

# STATUS sticky bits
ST_EMERGENCY = 1 << 0
ST_WARN = 1 << 1
ST_SENSOR_LOST = 1 << 2
ST_TELEM_STALE = 1 << 3
ST_TELEM_DROPPED = 1 << 4
ST_SATURATED = 1 << 5
ST_THROTTLE = 1 << 6
ST_PEAK = 1 << 7
ST_WINDOW_DONE = 1 << 8
ST_CAP_ACTIVE = 1 << 9
STICKY_MASK = 0x3FF

# STATUS live bits
ST_COMMIT_PENDING = 16
ST_CAP_LIMITING = 17
ST_STALE_NOW = 18
ST_PEAK_NOW = 19
ST_THROTTLE_NOW = 20
ST_ALL_MASKED = 24

RATIO_FIELD = 0x1FFFF


def sat32(value):
    return min(max(value, 0), MASK32)


def sats32(value):
    return min(max(value, -(1 << 31)), (1 << 31) - 1)


def signed16(value):
    return value - 0x10000 if value & 0x8000 else value


def signed8(value):
    return value - 0x100 if value & 0x80 else value


def strobe_mask(strb):
    mask = 0
    for byte in range(4):
        if strb >> byte & 1:
            mask |= 0xFF << (8 * byte)
    return mask


def average_step(average, source, shift):
    """One exponential-average update at 16 fraction bits, rounded away from the old value."""
    delta = (source << AVG_FRAC) - average
    if delta >= 0:
        return average + ((delta + (1 << shift) - 1) >> shift)
    return average + (delta >> shift)


def pi_step(integrator, margin, kp, ki, shift, ratio_min):
    """One cap controller update, returning the integrator and the cap ratio."""
    floor = min(max(ratio_min, RATIO_FLOOR), RATIO_ONE)
    p = (kp * margin) >> shift
    q = (ki * margin) >> shift

    # Anti-windup hold, then the clamp to the cap ratio's range
    u = (integrator + p) >> 16
    if not ((u >= RATIO_ONE and q > 0) or (u <= floor and q < 0)):
        integrator += q
    integrator = min(max(integrator, floor << 16), INTEGRATOR_RESET)
    ratio = min(max((integrator + p) >> 16, floor), RATIO_ONE)
    return integrator, ratio


class DpcModel:
    """State of nvr_dpc_top in one cycle, stepped by one edge at a time."""

    def __init__(self, num_domains=4, sensors_per_domain=4, num_events=8, num_rails=2):
        self.num_domains = num_domains
        self.sensors_per_domain = sensors_per_domain
        self.num_sensors = num_domains * sensors_per_domain
        self.num_events = num_events
        self.num_rails = num_rails
        self.domain_of = [s // sensors_per_domain for s in range(self.num_sensors)]
        self.event_mask = (1 << num_events) - 1
        self._build_register_map()

        # Inputs of the current cycle
        self.rst_n = 0
        self.sensor_valid = [0] * self.num_sensors
        self.sensor_code = [0] * self.num_sensors
        self.event = 0
        self.telem = None
        self.throttle_n = 1
        self.apb = None

        self.cycle = 0
        self.reset()

    # Register map

    def _build_register_map(self):
        settings = {
            REG_CTRL: (0x1FF, 0x2),
            REG_WINDOW: (0xFFFF, 4096),
            REG_RAMP_STEP: (RATIO_FIELD, 1024),
            REG_RAMP_INTERVAL: (0xFFFF, 64),
            REG_THROTTLE_RATIO: (RATIO_FIELD, 32768),
            REG_PEAK_RATIO: (RATIO_FIELD, 32768),
            REG_SAFE_RATIO: (RATIO_FIELD, 16384),
            REG_RATIO_MIN: (RATIO_FIELD, 1024),
            REG_PL1: (MASK32, MASK32),
            REG_PL2: (MASK32, MASK32),
            REG_TAU: (0xF0F, 0x208),
            REG_PI_GAIN: (MASK32, 0),
            REG_PI_SHIFT: (0x1F, 16),
            REG_PEAK_ENERGY: (MASK32, MASK32),
            REG_PEAK_HOLD: (0xFFFF, 4),
            REG_TELEM_SCALE: (0xFFFF, 256),
            REG_TELEM_TIMEOUT: (0xFF, 4),
            REG_SENSOR_TIMEOUT: (0xFFFF, 64),
        }
        for rail in range(self.num_rails):
            settings[REG_ICC_MAX + 4 * rail] = (0xFFF, 0xFFF)
        for domain in range(self.num_domains):
            base = DOMAIN_BASE + DOMAIN_STRIDE * domain
            settings[base + DREG_SW_RATIO] = (RATIO_FIELD, RATIO_ONE)
            settings[base + DREG_LEVELS] = (0xFFFFF, 0x40000)
            settings[base + DREG_EMERG_RATIO] = (RATIO_FIELD, 16384)
            settings[base + DREG_WARN_RATIO] = (RATIO_FIELD, 49152)
            settings[base + DREG_HOLD] = (0xFFFF, 256)
            settings[base + DREG_LEAKAGE] = (MASK32, 0)
            for event in range(self.num_events):
                settings[WEIGHT_BASE + 4 * (domain * WEIGHT_STRIDE + event)] = (0xFFFF, 0)
        for sensor in range(self.num_sensors):
            settings[SENSOR_CFG_BASE + 4 * sensor] = (0x1FF, 0)
        self.setting_fields = settings

        read_only = {REG_ID, REG_CONFIG, REG_THROTTLE_COUNT, REG_TELEM_DROPPED, REG_ENERGY_EST_LO,
                     REG_ENERGY_EST_HI, REG_ENERGY_MEAS_LO, REG_ENERGY_MEAS_HI, REG_WINDOW_COUNT_LO,
                     REG_WINDOW_COUNT_HI, REG_CAP_RATIO, REG_AVG1, REG_AVG2, REG_MARGIN1, REG_MARGIN2,
                     REG_WINDOW_EST, REG_WINDOW_MEAS}
        for domain in range(self.num_domains):
            base = DOMAIN_BASE + DOMAIN_STRIDE * domain
            for offset in (DREG_RATIO, DREG_STATUS, DREG_EMERG_EVENTS, DREG_WARN_EVENTS, DREG_EDGES_LO,
                           DREG_EDGES_HI):
                read_only.add(base + offset)
        for sensor in range(self.num_sensors):
            read_only.add(LOWEST_BASE + 4 * sensor)
        self.read_only = read_only
        self.mapped = set(settings) | read_only | {REG_COMMIT, REG_STATUS, REG_IRQ_MASK, REG_SENSOR_LOST}
        self.config_word = (self.num_domains | self.sensors_per_domain << 4 | self.num_events << 8
                            | self.num_rails << 16)

    # Reset

    def reset(self):
        nd, ns, nr = self.num_domains, self.num_sensors, self.num_rails
        self.shadow = {address: reset for address, (_, reset) in self.setting_fields.items()}
        self.active = dict(self.shadow)
        self._decode()

        # Sensors
        self.reg_valid = [0] * ns
        self.reg_code = [0] * ns
        self.emerg_state = [0] * ns
        self.warn_run = [0] * ns
        self.silence = [0] * ns
        self.lowest = [CODE_MAX] * ns
        self.lost = 0

        # Domains
        self.target = [RATIO_ONE] * nd
        self.emerg_target = [RATIO_ONE] * nd
        self.ratio = [RATIO_ONE] * nd
        self.accum = [0] * nd
        self.enable = [1] * nd
        self.override = [0] * nd
        self.armed = [1] * nd
        self.ramp_count = [0] * nd
        self.level_prev = [0] * nd
        self.warn_prev = [0] * nd
        self.hold_emerg = [0] * nd
        self.hold_emerg_count = [0] * nd
        self.hold_warn = [0] * nd
        self.hold_warn_count = [0] * nd
        self.emerg_events = [0] * nd
        self.warn_events = [0] * nd
        self.edges = [0] * nd
        self.edges_hold = [0] * nd
        self.ratio_copy = [RATIO_ONE] * nd
        self.trace_valid = [0] * nd
        self.trace_ratio = [RATIO_ONE] * nd
        self.event_counts = [[0] * self.num_events for _ in range(nd)]

        # Windows and telemetry
        self.timer = 0
        self.had_sample = [0] * nr
        self.latest = [(0, 0)] * nr
        self.power = [0] * nr
        self.energy_sum = [0] * nr
        self.miss = [0] * nr
        self.stale = [0] * nr
        self.restart = 1
        self.average1 = 0
        self.average2 = 0
        self.margin1 = 0
        self.margin2 = 0
        self.integrator = INTEGRATOR_RESET
        self.cap = RATIO_ONE
        self.window_est = 0
        self.window_meas = 0
        self.energy_est = 0
        self.energy_meas = 0
        self.window_count = 0
        self.energy_est_hold = 0
        self.energy_meas_hold = 0
        self.window_count_hold = 0
        self.publish_at = None
        self.publish_results = None
        self.trace_window = None
        self.dropped_pipe = 0
        self.dropped = 0
        self.peak_sample = None
        self.peak = 0
        self.peak_count = 0

        self.throttle_sync1 = 1
        self.throttle_sync2 = 1
        self.throttle_prev = 1
        self.throttle_count = 0

        # Registers and APB
        self.sticky = 0
        self.irq_mask = 0
        self.irq = 0
        self.pending = 0
        self.write_pending = None
        self.response = None

    def _decode(self):
        active = self.active
        ctrl = active[REG_CTRL]
        self.en = ctrl & CTRL_EN != 0
        self.droop_en = ctrl & CTRL_DROOP_EN != 0
        self.cap_en = ctrl & CTRL_CAP_EN != 0
        self.pl1_en = ctrl & CTRL_PL1_EN != 0
        self.pl2_en = ctrl & CTRL_PL2_EN != 0
        self.pl1_src = ctrl & CTRL_PL1_SRC != 0
        self.pl2_src = ctrl & CTRL_PL2_SRC != 0
        self.peak_current_en = ctrl & CTRL_PEAK_CURRENT_EN != 0
        self.peak_energy_en = ctrl & CTRL_PEAK_ENERGY_EN != 0
        self.capping = self.cap_en and (self.pl1_en or self.pl2_en)
        self.window = active[REG_WINDOW]
        self.ramp_step = max(active[REG_RAMP_STEP], 1)
        self.ramp_interval = active[REG_RAMP_INTERVAL]
        self.throttle_ratio = min(active[REG_THROTTLE_RATIO], RATIO_ONE)
        self.peak_ratio = min(active[REG_PEAK_RATIO], RATIO_ONE)
        self.safe_ratio = min(active[REG_SAFE_RATIO], RATIO_ONE)
        self.ratio_min = min(active[REG_RATIO_MIN], RATIO_ONE)
        self.pl1 = active[REG_PL1]
        self.pl2 = active[REG_PL2]
        self.k1 = active[REG_TAU] & 0xF
        self.k2 = active[REG_TAU] >> 8 & 0xF
        self.kp = signed16(active[REG_PI_GAIN] & 0xFFFF)
        self.ki = signed16(active[REG_PI_GAIN] >> 16)
        self.pi_shift = active[REG_PI_SHIFT]
        self.peak_energy = active[REG_PEAK_ENERGY]
        self.peak_hold = active[REG_PEAK_HOLD]
        self.telem_scale = active[REG_TELEM_SCALE]
        self.telem_timeout = active[REG_TELEM_TIMEOUT]
        self.sensor_timeout = active[REG_SENSOR_TIMEOUT]
        self.icc_max = [active[REG_ICC_MAX + 4 * r] for r in range(self.num_rails)]

        nd = self.num_domains
        bases = [DOMAIN_BASE + DOMAIN_STRIDE * d for d in range(nd)]
        self.sw_ratio = [min(active[b + DREG_SW_RATIO], RATIO_ONE) for b in bases]
        levels = [active[b + DREG_LEVELS] for b in bases]
        self.emerg_level = [v & 0xFF for v in levels]
        self.warn_level = [v >> 8 & 0xFF for v in levels]
        self.warn_count = [max(v >> 16 & 0xF, 1) for v in levels]
        self.emerg_ratio = [min(active[b + DREG_EMERG_RATIO], RATIO_ONE) for b in bases]
        self.warn_ratio = [min(active[b + DREG_WARN_RATIO], RATIO_ONE) for b in bases]
        self.hold = [active[b + DREG_HOLD] for b in bases]
        self.leakage = [active[b + DREG_LEAKAGE] for b in bases]
        self.weight = [[active[WEIGHT_BASE + 4 * (d * WEIGHT_STRIDE + e)] for e in range(self.num_events)]
                       for d in range(nd)]
        configs = [active[SENSOR_CFG_BASE + 4 * s] for s in range(self.num_sensors)]
        self.offset = [signed8(v & 0xFF) for v in configs]
        self.mask = [v >> 8 & 1 for v in configs]
        spd = self.sensors_per_domain
        self.unmasked_bits = [sum(1 << s for s in range(d * spd, (d + 1) * spd) if not self.mask[s])
                              for d in range(nd)]
        self.all_masked = [int(bits == 0) for bits in self.unmasked_bits]

    def _commit(self):
        old_window = self.active[REG_WINDOW]
        self.active = dict(self.shadow)
        self._decode()
        return self.active[REG_WINDOW] != old_window

    # Outputs of the current cycle

    @property
    def alert(self):
        return int(any(self.hold_emerg))

    # Register reads

    def status_word(self):
        word = self.sticky
        word |= self.pending << ST_COMMIT_PENDING
        word |= int(self.cap < RATIO_ONE) << ST_CAP_LIMITING
        word |= int(any(self.stale)) << ST_STALE_NOW
        word |= self.peak << ST_PEAK_NOW
        word |= int(self.throttle_sync2 == 0) << ST_THROTTLE_NOW
        for domain, masked in enumerate(self.all_masked):
            word |= masked << (ST_ALL_MASKED + domain)
        return word

    def refused(self, write, address, wdata, strb):
        if address & 3 or address not in self.mapped:
            return True
        if not write:
            return False
        if address in self.read_only:
            return True
        if address in self.setting_fields:
            if self.pending:
                return True
            if address == REG_WINDOW:
                mask = strobe_mask(strb)
                value = (self.shadow[address] & ~mask | wdata & mask) & 0xFFFF
                if value < WINDOW_MIN:
                    return True
        return False

    def read(self, address):
        """Read word in the current cycle, with the side effects due at the next edge."""
        if address in self.setting_fields:
            return self.shadow[address], None
        if address < DOMAIN_BASE:
            if address == REG_ID:
                return DPC_ID, None
            if address == REG_CONFIG:
                return self.config_word, None
            if address == REG_STATUS:
                return self.status_word(), None
            if address == REG_IRQ_MASK:
                return self.irq_mask, None
            if address == REG_SENSOR_LOST:
                return self.lost, None
            if address == REG_THROTTLE_COUNT:
                return self.throttle_count & MASK32, None
            if address == REG_TELEM_DROPPED:
                return self.dropped & MASK32, None
            if address == REG_ENERGY_EST_LO:
                return self.energy_est & MASK32, ("energy_est_hold", self.energy_est >> 32 & MASK32)
            if address == REG_ENERGY_EST_HI:
                return self.energy_est_hold, None
            if address == REG_ENERGY_MEAS_LO:
                return self.energy_meas & MASK32, ("energy_meas_hold", self.energy_meas >> 32 & MASK32)
            if address == REG_ENERGY_MEAS_HI:
                return self.energy_meas_hold, None
            if address == REG_WINDOW_COUNT_LO:
                return self.window_count & MASK32, ("window_count_hold", self.window_count >> 32 & MASK32)
            if address == REG_WINDOW_COUNT_HI:
                return self.window_count_hold, None
            if address == REG_CAP_RATIO:
                return self.cap, None
            if address == REG_AVG1:
                return self.average1 >> AVG_FRAC & MASK32, None
            if address == REG_AVG2:
                return self.average2 >> AVG_FRAC & MASK32, None
            if address == REG_MARGIN1:
                return self.margin1 & MASK32, None
            if address == REG_MARGIN2:
                return self.margin2 & MASK32, None
            if address == REG_WINDOW_EST:
                return self.window_est, None
            if address == REG_WINDOW_MEAS:
                return self.window_meas, None
            return 0, None
        if address < SENSOR_CFG_BASE:
            domain, offset = divmod(address - DOMAIN_BASE, DOMAIN_STRIDE)
            if offset == DREG_RATIO:
                return self.ratio[domain], None
            if offset == DREG_STATUS:
                lost = int(self.en and self.lost & self.unmasked_bits[domain] != 0)
                word = (self.hold_emerg[domain] | self.hold_warn[domain] << 1 | lost << 2
                        | self.all_masked[domain] << 3)
                return word, None
            if offset == DREG_EMERG_EVENTS:
                return self.emerg_events[domain] & MASK32, None
            if offset == DREG_WARN_EVENTS:
                return self.warn_events[domain] & MASK32, None
            if offset == DREG_EDGES_LO:
                return self.edges[domain] & MASK32, ("edges_hold", domain, self.edges[domain] >> 32 & MASK32)
            if offset == DREG_EDGES_HI:
                return self.edges_hold[domain], None
            return 0, None
        if LOWEST_BASE <= address < WEIGHT_BASE:
            sensor = (address - LOWEST_BASE) >> 2
            return self.lowest[sensor], ("lowest", sensor)
        return 0, None

    # One edge

    def step(self):
        """Advance from the current cycle to the next one with the inputs of the current cycle."""
        if not self.rst_n:
            self.reset()
            self.cycle += 1
            return
        nd = self.num_domains
        spd = self.sensors_per_domain
        en = self.en
        droop_on = en and self.droop_en
        sticky_set = 0

        # APB access cycle, from the state of this cycle
        response = None
        read_effect = None
        write_now = self.write_pending
        self.write_pending = None
        if self.apb is not None:
            write, address, wdata, strb = self.apb
            if self.refused(write, address, wdata, strb):
                response = (0, 1)
            elif write:
                response = (0, 0)
                self.write_pending = (address, wdata, strb)
            else:
                rdata, read_effect = self.read(address)
                response = (rdata, 0)

        # Sensors
        reg_valid = self.reg_valid
        reg_code = self.reg_code
        offset = self.offset
        mask = self.mask
        emerg_state = self.emerg_state
        warn_run = self.warn_run
        silence = self.silence
        lowest = self.lowest
        lost_old = self.lost
        lost_set = 0
        timeout = self.sensor_timeout
        levels = [0] * nd
        warns = [0] * nd
        for domain in range(nd):
            emerg_level = self.emerg_level[domain]
            warn_level = self.warn_level[domain]
            warn_count = self.warn_count[domain]
            level = 0
            warn = 0
            for sensor in range(domain * spd, domain * spd + spd):
                masked = mask[sensor]
                run = warn_run[sensor]
                warning = warn_level != 0 and run >= warn_count
                if reg_valid[sensor]:
                    code = reg_code[sensor] + offset[sensor]
                    code = 0 if code < 0 else CODE_MAX if code > CODE_MAX else code
                    state = code < emerg_level
                    if code < warn_level:
                        warn_run[sensor] = run + 1 if run < WARN_RUN_MAX else WARN_RUN_MAX
                    else:
                        warn_run[sensor] = 0
                    if not masked:
                        if code < lowest[sensor]:
                            lowest[sensor] = code
                    silence[sensor] = 0
                else:
                    state = emerg_state[sensor]
                    if en and not masked:
                        count = silence[sensor] + 1
                        if timeout and count >= timeout:
                            lost_set |= 1 << sensor
                        silence[sensor] = count if count < SILENCE_MAX else SILENCE_MAX
                # Choice: after a disabled or masked cycle only the held state restarts at 0. A code
                # registered in the next cycle still sets that cycle's state, as any code does.
                if masked or not en:
                    emerg_state[sensor] = 0
                    warn_run[sensor] = 0
                    silence[sensor] = 0
                else:
                    emerg_state[sensor] = state
                    level |= state
                    warn |= warning
            if droop_on:
                levels[domain] = int(level)
                warns[domain] = int(warn)

        # Lost bits that turn from 0 to 1
        if lost_set & ~lost_old:
            sticky_set |= ST_SENSOR_LOST

        # Droop holds, ceilings and the clock of each domain
        cap = self.cap
        throttled = self.throttle_sync2 == 0

        # Ceilings, where throttle still enters T and R_e while disabled
        base_ceiling = RATIO_ONE if cap > RATIO_ONE else cap
        if throttled and self.throttle_ratio < base_ceiling:
            base_ceiling = self.throttle_ratio
        if self.peak and self.peak_ratio < base_ceiling:
            base_ceiling = self.peak_ratio
        event = self.event
        event_mask = self.event_mask
        num_events = self.num_events
        ratio_interval = self.ramp_interval
        ramp_step = self.ramp_step
        for domain in range(nd):
            hold_emerg = self.hold_emerg[domain]
            hold_warn = self.hold_warn[domain]
            ceiling = self.sw_ratio[domain]
            if base_ceiling < ceiling:
                ceiling = base_ceiling
            if hold_emerg and self.emerg_ratio[domain] < ceiling:
                ceiling = self.emerg_ratio[domain]
            if hold_warn and self.warn_ratio[domain] < ceiling:
                ceiling = self.warn_ratio[domain]
            if en and lost_old & self.unmasked_bits[domain] and self.safe_ratio < ceiling:
                ceiling = self.safe_ratio
            emerg_ratio = self.emerg_ratio[domain]
            target_next = ceiling if ceiling > RATIO_FLOOR else RATIO_FLOOR
            emerg_target_next = emerg_ratio if emerg_ratio < ceiling else ceiling
            if emerg_target_next < RATIO_FLOOR:
                emerg_target_next = RATIO_FLOOR

            ratio = self.ratio[domain]
            enabled = self.enable[domain]
            if en:
                level = levels[domain]
                warn = warns[domain]

                # Holds
                if level:
                    self.hold_emerg[domain] = 1
                    self.hold_emerg_count[domain] = self.hold[domain]
                elif hold_emerg and self.hold_emerg_count[domain] > 0:
                    self.hold_emerg_count[domain] -= 1
                else:
                    self.hold_emerg[domain] = 0
                if warn:
                    self.hold_warn[domain] = 1
                    self.hold_warn_count[domain] = self.hold[domain]
                elif hold_warn and self.hold_warn_count[domain] > 0:
                    self.hold_warn_count[domain] -= 1
                else:
                    self.hold_warn[domain] = 0

                # Entry counts
                entry = level and not self.level_prev[domain]
                if entry:
                    self.emerg_events[domain] += 1
                    sticky_set |= ST_EMERGENCY
                if warn and not self.warn_prev[domain]:
                    self.warn_events[domain] += 1
                    sticky_set |= ST_WARN
                self.warn_prev[domain] = warn
                self.level_prev[domain] = level

                # Events at enabled edges
                if enabled:
                    bits = event >> (domain * num_events) & event_mask
                    if bits:
                        counts = self.event_counts[domain]
                        for index in range(num_events):
                            if bits >> index & 1 and counts[index] < EVENT_COUNT_MAX:
                                counts[index] += 1

                # Edge generator
                armed = self.armed[domain]
                if entry and armed:
                    self.enable[domain] = 0
                    self.accum[domain] = 0
                    self.armed[domain] = 0
                else:
                    total = self.accum[domain] + ratio
                    self.enable[domain] = 1 if total >= RATIO_ONE else 0
                    self.accum[domain] = total & 0xFFFF
                    self.armed[domain] = 1 if (armed or enabled) else 0

                # Effective ratio
                target = self.target[domain]
                if entry:
                    emerg_target = self.emerg_target[domain]
                    self.ratio[domain] = emerg_target if emerg_target < ratio else ratio
                    self.override[domain] = 1
                    self.ramp_count[domain] = 0
                elif self.override[domain]:
                    self.ratio[domain] = target if target < ratio else ratio
                    self.override[domain] = 0
                    self.ramp_count[domain] = 0
                elif target < ratio:
                    self.ratio[domain] = target
                    self.ramp_count[domain] = 0
                elif target > ratio:
                    if self.ramp_count[domain] + 1 >= ratio_interval:
                        raised = ratio + ramp_step
                        self.ratio[domain] = target if target < raised else raised
                        self.ramp_count[domain] = 0
                    else:
                        self.ramp_count[domain] += 1
                else:
                    self.ramp_count[domain] = 0
            else:
                self.hold_emerg[domain] = 0
                self.hold_emerg_count[domain] = 0
                self.hold_warn[domain] = 0
                self.hold_warn_count[domain] = 0
                self.warn_prev[domain] = 0
                self.level_prev[domain] = 0
                self.enable[domain] = 1
                self.accum[domain] = 0
                self.ratio[domain] = RATIO_ONE
                self.override[domain] = 0
                self.armed[domain] = 1
                self.ramp_count[domain] = 0
            self.target[domain] = target_next
            self.emerg_target[domain] = emerg_target_next

            # Trace and edge count
            self.trace_valid[domain] = 1 if ratio != self.ratio_copy[domain] else 0
            self.trace_ratio[domain] = ratio
            self.ratio_copy[domain] = ratio
            self.edges[domain] += enabled

        # Telemetry
        telem = self.telem
        accepted = None
        dropped_now = 0
        if telem is not None:
            rail, voltage, current = telem
            if rail < self.num_rails:
                accepted = rail
                latest = list(self.latest)
                latest[rail] = (voltage, current)
                self.latest = latest
                power = list(self.power)
                power[rail] = voltage * current
                self.power = power
            else:
                dropped_now = 1
        if self.dropped_pipe:
            self.dropped += 1
            sticky_set |= ST_TELEM_DROPPED
        self.dropped_pipe = dropped_now
        peak_trigger = False
        if self.peak_sample is not None:
            rail, current = self.peak_sample
            if en and self.peak_current_en and current > self.icc_max[rail]:
                peak_trigger = True
        self.peak_sample = (accepted, telem[2]) if accepted is not None else None

        # Throttle synchronizer and its count
        if throttled and self.throttle_prev:
            self.throttle_count += 1
            sticky_set |= ST_THROTTLE
        self.throttle_prev = self.throttle_sync2
        self.throttle_sync2 = self.throttle_sync1
        self.throttle_sync1 = self.throttle_n

        # Window timer
        window_end = False
        if en:
            if self.timer == self.window - 1:
                window_end = True
                self.timer = 0
            else:
                self.timer += 1
            if accepted is not None:
                self.had_sample[accepted] = 1
            self.energy_sum = [total + power for total, power in zip(self.energy_sum, self.power)]
        else:
            self.timer = 0

        # Publish
        trace_window = None
        if self.publish_at == self.cycle:
            trace_window, sticky_set_publish, energy_peak = self._publish()
            sticky_set |= sticky_set_publish
            peak_trigger = peak_trigger or energy_peak
            self.publish_at = None

        # Peak ceiling
        if not en:
            self.peak = 0
            self.peak_count = 0
        elif peak_trigger:
            self.peak = 1
            self.peak_count = self.peak_hold
            sticky_set |= ST_PEAK
        elif window_end and self.peak:
            if self.peak_count == 0:
                self.peak = 0
            else:
                self.peak_count -= 1
        self.trace_window = trace_window

        if not (en and self.capping):
            self.integrator = INTEGRATOR_RESET
            self.cap = RATIO_ONE

        # Read side effects
        if read_effect is not None:
            kind = read_effect[0]
            if kind == "lowest":
                sensor = read_effect[1]
                if self.reg_valid[sensor] and not self.mask[sensor]:
                    code = self.reg_code[sensor] + self.offset[sensor]
                    lowest[sensor] = 0 if code < 0 else CODE_MAX if code > CODE_MAX else code
                else:
                    lowest[sensor] = CODE_MAX
            elif kind == "edges_hold":
                self.edges_hold[read_effect[1]] = read_effect[2]
            else:
                setattr(self, kind, read_effect[1])

        # Interrupt from this cycle's status
        self.irq = int(self.sticky & self.irq_mask != 0)

        # Register writes, where a set at the same edge wins over a clear
        lost_clear = 0
        commit_go = False
        if write_now is not None:
            address, wdata, strb = write_now
            bytes_mask = strobe_mask(strb)
            if address in self.setting_fields:
                field = self.setting_fields[address][0]
                self.shadow[address] = (self.shadow[address] & ~bytes_mask | wdata & bytes_mask) & field
            elif address == REG_IRQ_MASK:
                self.irq_mask = (self.irq_mask & ~bytes_mask | wdata & bytes_mask) & STICKY_MASK
            elif address == REG_STATUS:
                self.sticky &= ~(wdata & bytes_mask & STICKY_MASK)
            elif address == REG_SENSOR_LOST:
                lost_clear = wdata & bytes_mask
            elif address == REG_COMMIT:
                commit_go = wdata & bytes_mask & 1 == 1
        self.lost = (lost_old & ~lost_clear | lost_set) & ((1 << self.num_sensors) - 1)
        self.sticky |= sticky_set

        # Commit and window end
        if window_end:
            snapshot = self.event_counts
            self.event_counts = [[0] * num_events for _ in range(nd)]
            had = self.had_sample
            self.had_sample = [0] * self.num_rails
            energy_sum = self.energy_sum
            self.energy_sum = [0] * self.num_rails
        window_changed = False
        if commit_go and not self.pending:
            if en:
                self.pending = 1
            else:
                window_changed = self._commit()
        elif window_end and self.pending:
            self.pending = 0
            window_changed = self._commit()
        if not en:
            self.miss = [0] * self.num_rails
            self.stale = [0] * self.num_rails
            self.restart = 1
        if window_end and self.en:
            self._compute(snapshot, had, energy_sum, window_changed)
        elif window_changed:
            self.restart = 1

        # Sensor input registers
        self.reg_valid = list(self.sensor_valid)
        self.reg_code = list(self.sensor_code)

        self.response = response
        self.cycle += 1

    # Window computation

    def _compute(self, counts, had, energy_sum, window_changed):
        """Results of the window ending now, with the settings that act from the next cycle."""
        estimate = sum(self.leakage)
        for domain in range(self.num_domains):
            weights = self.weight[domain]
            for index, count in enumerate(counts[domain]):
                estimate += weights[index] * count
        saturated = estimate > MASK32
        estimate = sat32(estimate)

        measured = sum((total * self.telem_scale) >> 20 for total in energy_sum)
        saturated = saturated or measured > MASK32
        measured = sat32(measured)

        miss = [0 if had[r] else min(self.miss[r] + 1, MISS_MAX) for r in range(self.num_rails)]
        stale = [int(self.telem_timeout != 0 and count >= self.telem_timeout) for count in miss]
        any_stale = any(stale)

        results = {"estimate": estimate, "measured": measured, "miss": miss, "stale": stale,
                   "saturated": saturated, "limits": None, "peak": False}
        if window_changed:
            self.restart = 1
        else:
            source1 = measured if self.pl1_src and not any_stale else estimate
            source2 = measured if self.pl2_src and not any_stale else estimate
            if self.restart:
                average1 = source1 << AVG_FRAC
                average2 = source2 << AVG_FRAC
                self.restart = 0
            else:
                average1 = average_step(self.average1, source1, self.k1)
                average2 = average_step(self.average2, source2, self.k2)
            margin1 = sats32(self.pl1 - (average1 >> AVG_FRAC))
            margin2 = sats32(self.pl2 - (average2 >> AVG_FRAC))
            results["peak"] = self.peak_energy_en and estimate > self.peak_energy
            integrator, cap = INTEGRATOR_RESET, RATIO_ONE
            if self.capping:
                if self.pl1_en and self.pl2_en:
                    margin = min(margin1, margin2)
                else:
                    margin = margin1 if self.pl1_en else margin2
                integrator, cap = pi_step(self.integrator, margin, self.kp, self.ki, self.pi_shift, self.ratio_min)
            results["limits"] = (average1, average2, margin1, margin2, integrator, cap)
        self.publish_results = results
        self.publish_at = self.cycle + PUBLISH_DELAY

    def _publish(self):
        results = self.publish_results
        self.publish_results = None
        sticky = ST_WINDOW_DONE
        self.window_est = results["estimate"]
        self.window_meas = results["measured"]
        self.energy_est = (self.energy_est + results["estimate"]) & MASK64
        self.energy_meas = (self.energy_meas + results["measured"]) & MASK64
        self.window_count = (self.window_count + 1) & MASK64
        if any(new and not old for new, old in zip(results["stale"], self.stale)):
            sticky |= ST_TELEM_STALE
        self.stale = results["stale"]
        self.miss = results["miss"]
        if results["saturated"]:
            sticky |= ST_SATURATED
        if results["limits"] is not None:
            (self.average1, self.average2, self.margin1, self.margin2, self.integrator,
             self.cap) = results["limits"]
        if self.cap < RATIO_ONE:
            sticky |= ST_CAP_ACTIVE
        return (results["estimate"], results["measured"], self.cap), sticky, results["peak"]
