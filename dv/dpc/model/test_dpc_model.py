#!/usr/bin/env python3
"""Self-tests of the DPC reference model against hand calculations."""

import os
import random
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from dpc_model import (BUILDS, DpcModel, average_step, pi_step, REG_CAP_RATIO, REG_COMMIT, REG_CTRL,
                       REG_ENERGY_EST_HI, REG_ENERGY_EST_LO, REG_MARGIN1, REG_AVG1, REG_PI_GAIN, REG_PI_SHIFT,
                       REG_PL1, REG_STATUS, REG_TAU, REG_WINDOW, REG_RAMP_STEP, REG_RAMP_INTERVAL, DOMAIN_BASE,
                       DREG_SW_RATIO, DREG_LEVELS, DREG_EMERG_RATIO, DREG_LEAKAGE, DREG_EMERG_EVENTS, DREG_EDGES_LO,
                       DREG_EDGES_HI, DREG_HOLD, DREG_STATUS, DREG_WARN_EVENTS, LOWEST_BASE, WEIGHT_BASE,
                       REG_ICC_MAX, REG_IRQ_MASK, REG_PEAK_HOLD, REG_SENSOR_LOST, REG_TELEM_SCALE,
                       REG_TELEM_TIMEOUT, REG_THROTTLE_COUNT, REG_WINDOW_MEAS)

RESULTS = {"passed": 0, "failed": 0}

CTRL_ON = 0x3
CTRL_CAP_PL1 = 0x4 | 0x8
CTRL_PEAK_CURRENT = 0x80
STATUS_SATURATED = 1 << 5
STATUS_THROTTLE = 1 << 6
STATUS_PEAK = 1 << 7
STATUS_TELEM_STALE = 1 << 3
STATUS_SENSOR_LOST = 1 << 2
STATUS_PENDING = 1 << 16
STATUS_CAP_LIMITING = 1 << 17
STATUS_STALE_NOW = 1 << 18
STATUS_PEAK_NOW = 1 << 19


def expect(condition, message):
    if condition:
        RESULTS["passed"] += 1
    else:
        RESULTS["failed"] += 1
        print(f"FAIL {message}")


class Bench:
    """Drives the model with quiet sensors and records its outputs by cycle."""

    def __init__(self, build="small", code=200):
        self.model = DpcModel(*BUILDS[build])
        self.enables = {}
        self.ratios = {}
        self.windows = {}
        self.alerts = {}
        for sensor in range(self.model.num_sensors):
            self.model.sensor_valid[sensor] = 1
            self.model.sensor_code[sensor] = code
        self.model.rst_n = 0
        self.tick(2)
        self.model.rst_n = 1

    @property
    def cycle(self):
        return self.model.cycle

    def tick(self, count=1):
        model = self.model
        for _ in range(count):
            cycle = model.cycle
            self.enables[cycle] = tuple(model.enable)
            self.alerts[cycle] = model.alert
            for domain, valid in enumerate(model.trace_valid):
                if valid:
                    self.ratios[(cycle, domain)] = model.trace_ratio[domain]
            if model.trace_window is not None:
                self.windows[cycle] = model.trace_window
            model.step()
            model.telem = None
            model.apb = None

    def sample(self, rail, voltage, current):
        self.model.telem = (rail, voltage, current)
        self.tick()

    def access(self, write, address, data=0, strb=0xF):
        """One transfer with its first access cycle now, returning (rdata, pslverr)."""
        self.model.apb = (write, address, data, strb)
        self.tick()
        response = self.model.response
        self.tick()
        return response

    def write(self, address, data, strb=0xF):
        return self.access(1, address, data, strb)

    def read(self, address):
        return self.access(0, address)[0]

    def run_until(self, cycle):
        self.tick(cycle - self.cycle)

    def enable(self, ctrl=CTRL_ON):
        """Enable while disabled, returning the first enabled cycle."""
        self.write(REG_CTRL, ctrl)
        self.write(REG_COMMIT, 1)
        return self.cycle


def domain_register(domain, offset):
    return DOMAIN_BASE + 0x40 * domain + offset


def test_skip_example():
    bench = Bench()
    bench.write(domain_register(0, DREG_LEVELS), 100)
    bench.enable()
    bench.tick(10)
    t = bench.cycle
    bench.model.sensor_code[0] = 50
    bench.tick()
    bench.model.sensor_code[0] = 200
    bench.tick(300)
    enables = [bench.enables[t + i][0] for i in range(8)]
    expect(enables == [1, 1, 0, 0, 0, 0, 1, 0], f"skip example enables t..t+7 {enables}")
    expect(bench.ratios.get((t + 3, 0)) == 16384, "effective ratio 16384 on the trace at t + 3")
    expect(not bench.alerts[t + 1] and bench.alerts[t + 2], "alert rises in cycle t + 2")
    expect(bench.alerts[t + 258] and not bench.alerts[t + 259], "alert held for HOLD cycles after t + 2")
    expect(bench.read(domain_register(0, DREG_EMERG_EVENTS)) == 1, "one emergency entry counted")


def enabled_edges(bench, first, last, domain=0):
    return [cycle for cycle in range(first, last) if bench.enables[cycle][domain]]


def test_floor():
    bench = Bench()
    bench.write(domain_register(0, DREG_SW_RATIO), 1024)
    bench.write(domain_register(0, DREG_EMERG_RATIO), 1024)
    bench.write(domain_register(0, DREG_LEVELS), 100)
    bench.enable()
    bench.tick(200)
    start = bench.cycle
    bench.tick(640)
    edges = enabled_edges(bench, start, bench.cycle)
    gaps = {b - a for a, b in zip(edges, edges[1:])}
    expect(gaps == {64}, f"ratio 1024 gives an enabled edge every 64 cycles, gaps {gaps}")

    # A skip in every phase of the 64-cycle period
    worst = 0
    for phase in range(64):
        bench.tick(300 + phase)
        t = bench.cycle
        bench.model.sensor_code[0] = 50
        bench.tick()
        bench.model.sensor_code[0] = 200
        bench.tick(200)
        edges = enabled_edges(bench, t - 70, t + 200)
        worst = max(worst, max(b - a for a, b in zip(edges, edges[1:])))
    expect(worst == 128, f"at most 128 cycles across one skip, worst {worst}")


def test_edge_spacing():
    rng = random.Random(7)
    for ratio in (1024, 1025, 3000, 16384, 21845, 32769, 40000, 65535, 65536):
        bench = Bench()
        bench.write(domain_register(0, DREG_SW_RATIO), ratio)
        bench.enable()
        bench.tick(100)
        start = bench.cycle
        bench.tick(6000)
        flags = [bench.enables[cycle][0] for cycle in range(start, bench.cycle)]
        prefix = [0]
        for flag in flags:
            prefix.append(prefix[-1] + flag)
        worst = 0.0
        for _ in range(2000):
            length = rng.randint(1, 3000)
            first = rng.randrange(len(flags) - length)
            error = abs(prefix[first + length] - prefix[first] - length * ratio / 65536)
            worst = max(worst, error)
        expect(worst < 1, f"edges within 1 of L * R / 65536 at ratio {ratio}, worst {worst:.3f}")


def test_ramp():
    bench = Bench()
    bench.write(domain_register(0, DREG_SW_RATIO), 16384)
    bench.write(REG_WINDOW, 1024)
    first = bench.enable()
    end = first + 1023

    # Raise the software ratio at the first window end
    bench.write(domain_register(0, DREG_SW_RATIO), 65536)
    bench.write(REG_COMMIT, 1)
    bench.run_until(end + 4000)
    steps = sorted((cycle, value) for (cycle, domain), value in bench.ratios.items() if cycle > end)
    values = [value for _, value in steps]
    expect(values == list(range(16384 + 1024, 65537, 1024)), "ramp by 1024 from 16384 to 65536")

    # T rises in cycle end + 2, so the first step loads R at edge end + 66 and strobes in end + 67.
    cycles = [cycle for cycle, _ in steps]
    expect(cycles[0] == end + 67, f"first ramp strobe in cycle {cycles[0] - end} after the window end")
    expect({b - a for a, b in zip(cycles, cycles[1:])} == {64}, "one step every 64 cycles")

    # Step clipped at the target
    bench = Bench()
    bench.write(domain_register(0, DREG_SW_RATIO), 16384)
    bench.write(REG_RAMP_STEP, 5000)
    bench.write(REG_RAMP_INTERVAL, 10)
    bench.write(REG_WINDOW, 1024)
    first = bench.enable()
    end = first + 1023
    bench.write(domain_register(0, DREG_SW_RATIO), 65536)
    bench.write(REG_COMMIT, 1)
    bench.run_until(end + 400)
    steps = sorted((cycle, value) for (cycle, domain), value in bench.ratios.items() if cycle > end)
    values = [value for _, value in steps]
    expect(values == list(range(21384, 65536, 5000)) + [65536], f"steps of 5000 clipped at 65536 {values}")
    cycles = [cycle for cycle, _ in steps]
    expect(cycles[0] == end + 13 and {b - a for a, b in zip(cycles, cycles[1:])} == {10},
           "one step every 10 cycles")


def ratio_strobes(bench, after, domain=0):
    return sorted((cycle, value) for (cycle, d), value in bench.ratios.items() if d == domain and cycle > after)


def emergency_pulse(bench, sensor=0, code=50, normal=200):
    """Emergency code at the port for one cycle, returning the entry cycle."""
    bench.model.sensor_code[sensor] = code
    bench.tick()
    bench.model.sensor_code[sensor] = normal
    return bench.cycle


def test_ramp_after_entry():
    bench = Bench()
    bench.write(domain_register(0, DREG_SW_RATIO), 16384)
    bench.write(domain_register(0, DREG_EMERG_RATIO), 49152)
    bench.write(domain_register(0, DREG_LEVELS), 100)
    bench.write(domain_register(0, DREG_HOLD), 2000)
    bench.write(REG_WINDOW, 1024)
    first = bench.enable()
    end = first + 1023
    bench.write(domain_register(0, DREG_SW_RATIO), 65536)
    bench.write(REG_COMMIT, 1)

    # Entry ten cycles after the third ramp step, at ratio 20480
    bench.run_until(end + 67 + 3 * 64 + 9)
    entry = emergency_pulse(bench)
    hold = 2000
    bench.run_until(entry + hold + 200)
    strobes = ratio_strobes(bench, entry)
    rising = [(entry + 67 + 64 * j, 20480 + 1024 * (j + 1)) for j in range(28)]
    expect(strobes[:28] == rising, f"ramp to the emergency ratio from the second cycle after entry {strobes[:3]}")
    expect(strobes[28:29] == [(entry + hold + 68, 50176)], f"ramp resumes after the hold {strobes[28:29]}")

    # Interval 0 acts as 1
    bench = Bench()
    bench.write(domain_register(0, DREG_SW_RATIO), 16384)
    bench.write(REG_RAMP_STEP, 4096)
    bench.write(REG_RAMP_INTERVAL, 0)
    bench.write(REG_WINDOW, 1024)
    first = bench.enable()
    end = first + 1023
    bench.write(domain_register(0, DREG_SW_RATIO), 65536)
    bench.write(REG_COMMIT, 1)
    bench.run_until(end + 40)
    expected = [(end + 4 + j, 20480 + 4096 * j) for j in range(12)]
    expect(ratio_strobes(bench, end) == expected, "RAMP_INTERVAL 0 steps every cycle")


def test_skip_cost():
    ratio = 40000
    for delay in range(0, 40, 3):
        bench = Bench()
        bench.write(domain_register(0, DREG_SW_RATIO), ratio)
        bench.write(domain_register(0, DREG_EMERG_RATIO), 65536)
        bench.write(domain_register(0, DREG_LEVELS), 100)
        bench.write(domain_register(0, DREG_HOLD), 4)
        bench.enable()
        bench.tick(400 + delay)
        entry = emergency_pulse(bench)
        bench.tick(400)
        start = entry - 300
        flags = [bench.enables[cycle][0] for cycle in range(start, entry + 300)]
        prefix = [0]
        for flag in flags:
            prefix.append(prefix[-1] + flag)
        skip = entry + 1 - start
        low, high = 0.0, 0.0
        for begin in range(0, skip + 1):
            for last in range(skip + 1, len(flags) + 1, 7):
                error = prefix[last] - prefix[begin] - (last - begin) * ratio / 65536
                low, high = min(low, error), max(high, error)
        expect(flags[skip] == 0 and -3 < low and high < 1,
               f"a skip costs at most 2 edges, delay {delay}, error {low:.3f} to {high:.3f}")


def test_restart_after_disable():
    # Warn count from the first enabled cycle, not from the codes before it
    bench = Bench(code=100)
    bench.write(domain_register(0, DREG_LEVELS), 3 << 16 | 150 << 8)
    bench.write(REG_COMMIT, 1)
    bench.tick(30)
    first = bench.enable()
    bench.tick(20)
    expect(ratio_strobes(bench, first)[:1] == [(first + 7, 49152)], "warn ceiling three codes after enabling")
    expect(bench.read(domain_register(0, DREG_WARN_EVENTS)) == 1, "one warn entry")

    # An emergency code registered while disabled is not held into the enabled cycles
    bench = Bench()
    bench.write(domain_register(0, DREG_LEVELS), 100)
    bench.model.sensor_code[0] = 50
    bench.tick()
    bench.model.sensor_valid[0] = 0
    bench.model.sensor_code[0] = 200
    first = bench.enable()
    bench.tick(20)
    expect(not ratio_strobes(bench, first) and not any(bench.alerts[c] for c in range(first, bench.cycle)),
           "no emergency from a code seen while disabled")


def test_lost_ceiling_enabled_only():
    bench = Bench()
    bench.write(REG_WINDOW, 1024)
    first = bench.enable()
    end = first + 1023
    bench.run_until(first + 10)
    bench.model.sensor_valid[0] = 0
    bench.run_until(first + 73)
    expect(bench.read(REG_SENSOR_LOST) == 0, "not lost before the timeout")
    expect(bench.read(REG_SENSOR_LOST) == 1, "lost SENSOR_TIMEOUT + 2 cycles after the last strobe")
    expect(bench.read(domain_register(0, DREG_STATUS)) & 4, "lost ceiling shown while enabled")

    # Disable at the window end, the bit stays but the ceiling goes
    bench.write(REG_CTRL, 0x2)
    bench.write(REG_COMMIT, 1)
    bench.run_until(end + 5)
    expect(ratio_strobes(bench, end) == [(end + 3, 65536)], "ratio back at 65536 from the edge after disabling")
    expect(bench.read(REG_SENSOR_LOST) == 1, "lost bit kept while disabled")
    expect(bench.read(domain_register(0, DREG_STATUS)) & 4 == 0, "no lost ceiling while disabled")
    again = bench.enable()
    bench.tick(10)
    expect(ratio_strobes(bench, again) == [(again + 3, 16384)], "ceiling back from the first enabled cycle")


def test_telemetry_while_disabled():
    bench = Bench()
    bench.write(REG_WINDOW, 1024)
    bench.write(REG_TELEM_TIMEOUT, 2)
    first = bench.enable()
    publish = first + 1023 + 129
    bench.run_until(publish)
    expect(bench.read(REG_STATUS) & STATUS_STALE_NOW == 0, "one missed window is not stale")
    bench.run_until(publish + 1024)
    expect(bench.read(REG_STATUS) & STATUS_STALE_NOW, "two missed windows are stale")

    # Stale flags drop in the second disabled cycle, miss counts restart
    bench.write(REG_CTRL, 0x2)
    bench.write(REG_COMMIT, 1)
    end = first + 3 * 1024 - 1
    bench.run_until(end + 1)
    expect(bench.read(REG_STATUS) & STATUS_STALE_NOW, "stale in the first disabled cycle")
    expect(bench.read(REG_STATUS) & STATUS_STALE_NOW == 0, "not stale once disabled")
    bench.write(REG_STATUS, STATUS_TELEM_STALE)
    again = bench.enable()
    bench.run_until(again + 1023 + 129)
    expect(bench.read(REG_STATUS) & (STATUS_STALE_NOW | STATUS_TELEM_STALE) == 0, "miss count restarted")
    bench.run_until(again + 2047 + 129)
    status = bench.read(REG_STATUS)
    expect(status & STATUS_STALE_NOW and status & STATUS_TELEM_STALE, "stale again after two windows")


def test_measured_energy():
    bench = Bench()
    bench.write(REG_WINDOW, 1024)
    bench.write(REG_TELEM_SCALE, 256)
    first = bench.enable()
    end = first + 1023
    bench.run_until(end - 9)
    bench.sample(0, 1000, 2000)
    bench.run_until(end + 2048)
    bench.sample(0, 2000, 2000)
    bench.run_until(end + 3072 + 200)
    measured = [bench.windows[end + 129 + 1024 * n][1] for n in range(4)]
    expect(measured == [4882, 500000, 500488, 1000000], f"per-cycle power sums {measured}")
    expect(bench.read(REG_WINDOW_MEAS) == 1000000, "WINDOW_MEAS")

    # Each rail is shifted on its own and a dropped sample adds nothing
    bench = Bench("large")
    bench.write(REG_WINDOW, 1024)
    bench.write(REG_TELEM_SCALE, 1536)
    first = bench.enable()
    bench.sample(0, 1, 1)
    bench.sample(1, 1, 1)
    bench.sample(3, 4095, 4095)
    bench.run_until(first + 2047 + 130)
    expect(bench.windows[first + 2047 + 129][1] == 2, "rails rounded down one by one")


def test_saturation():
    bench = Bench("large")
    bench.write(REG_WINDOW, 1024)
    first = bench.enable()
    bench.run_until(first + 1023 + 130)
    expect(bench.read(REG_MARGIN1) == 0x7FFFFFFF, "reset limits saturate the margin")
    expect(bench.read(REG_STATUS) & STATUS_SATURATED == 0, "a margin sets no SATURATED")

    bench = Bench("large")
    bench.write(REG_WINDOW, 1024)
    bench.write(domain_register(0, DREG_LEAKAGE), 0xFFFFFFFF)
    bench.write(domain_register(1, DREG_LEAKAGE), 1)
    first = bench.enable()
    bench.run_until(first + 1023 + 130)
    expect(bench.windows[first + 1023 + 129][0] == 0xFFFFFFFF, "estimate saturates")
    expect(bench.read(REG_STATUS) & STATUS_SATURATED, "estimate sets SATURATED")

    bench = Bench("large")
    bench.write(REG_TELEM_SCALE, 65535)
    first = bench.enable()
    bench.sample(0, 4095, 4095)
    bench.sample(1, 4095, 4095)
    bench.run_until(first + 2 * 4096 + 130)
    expect(bench.windows[first + 2 * 4096 - 1 + 129][1] == 0xFFFFFFFF, "measured energy saturates")
    expect(bench.read(REG_STATUS) & STATUS_SATURATED, "measured energy sets SATURATED")


def cap_bench():
    """Estimate 3000 against PL1 2000, so the cap acts from the first window."""
    bench = Bench()
    bench.write(REG_WINDOW, 1024)
    bench.write(domain_register(0, DREG_LEAKAGE), 3000)
    bench.write(REG_PL1, 2000)
    bench.write(REG_TAU, 0)
    bench.write(REG_PI_GAIN, 1000 << 16)
    bench.write(REG_PI_SHIFT, 0)
    return bench, bench.enable(CTRL_ON | CTRL_CAP_PL1)


def test_cap_off():
    # Capping off at a window end that also changes WINDOW
    bench, first = cap_bench()
    end = first + 2 * 1024 - 1
    bench.run_until(first + 1023 + 130)
    bench.write(REG_CTRL, CTRL_ON | 0x8)
    bench.write(REG_WINDOW, 2048)
    bench.write(REG_COMMIT, 1)
    bench.run_until(end)
    expect(bench.read(REG_CAP_RATIO) == 65520, "cap kept in the last capping cycle")
    expect(bench.read(REG_CAP_RATIO) == 65536, "cap loaded at the edge after the first cycle without capping")
    expect(bench.read(REG_STATUS) & STATUS_CAP_LIMITING == 0, "CAP_LIMITING clear")
    bench.run_until(end + 130)
    expect(bench.windows.get(end + 129) == (3000, 0, 65536), f"skipped window shows the loaded cap {bench.windows.get(end + 129)}")

    # Capping back on starts from the top
    bench.write(REG_CTRL, CTRL_ON | CTRL_CAP_PL1)
    bench.write(REG_COMMIT, 1)
    second = end + 2048
    bench.run_until(second + 2048 + 130)
    caps = [bench.windows.get(second + 129 + 2048 * n, (None,) * 3)[2] for n in range(2)]
    expect(caps == [65520, 65505], f"cap from the top again {caps}")


def test_window_value():
    # Rewriting WINDOW with its own value is no change
    bench = Bench()
    bench.write(REG_WINDOW, 1024)
    bench.write(REG_TAU, 1)
    bench.write(domain_register(0, DREG_LEAKAGE), 1000)
    first = bench.enable()
    bench.write(domain_register(0, DREG_LEAKAGE), 3000)
    bench.write(REG_WINDOW, 1024)
    bench.run_until(first + 1024)
    bench.write(REG_COMMIT, 1)
    bench.run_until(first + 2047 + 130)
    expect(bench.read(REG_AVG1) == 2000, "same WINDOW averages as usual")

    bench = Bench()
    bench.write(REG_WINDOW, 1024)
    bench.write(REG_TAU, 1)
    bench.write(domain_register(0, DREG_LEAKAGE), 1000)
    first = bench.enable()
    bench.write(domain_register(0, DREG_LEAKAGE), 3000)
    bench.write(REG_WINDOW, 2048)
    bench.run_until(first + 1024)
    bench.write(REG_COMMIT, 1)
    bench.run_until(first + 2047 + 130)
    expect(bench.read(REG_AVG1) == 1000, "changed WINDOW skips the window")
    bench.run_until(first + 2047 + 2048 + 130)
    expect(bench.read(REG_AVG1) == 3000, "and restarts the next one")


def peak_bench(hold=0):
    bench = Bench()
    bench.write(REG_WINDOW, 1024)
    bench.write(REG_PEAK_HOLD, hold)
    bench.write(REG_ICC_MAX, 100)
    return bench, bench.enable(CTRL_ON | CTRL_PEAK_CURRENT)


def test_peak_edges():
    # PEAK_HOLD 0 holds for the rest of the trigger's window
    bench, first = peak_bench()
    end = first + 1023
    bench.run_until(first + 100)
    bench.sample(0, 100, 200)
    bench.run_until(end)
    expect(bench.read(REG_STATUS) & STATUS_PEAK_NOW, "held to the window end")
    expect(bench.read(REG_STATUS) & STATUS_PEAK_NOW == 0, "ended at the window end")

    # A trigger whose edge is the window end reloads the counter
    bench, first = peak_bench()
    end = first + 1023
    bench.run_until(first + 100)
    bench.sample(0, 100, 200)
    bench.run_until(end - 1)
    bench.sample(0, 100, 200)
    bench.run_until(end + 1024)
    expect(bench.read(REG_STATUS) & STATUS_PEAK_NOW, "reloaded at the window end")
    expect(bench.read(REG_STATUS) & STATUS_PEAK_NOW == 0, "ended one window later")

    # The trigger takes CTRL of the cycle after the sample
    for offset, triggered in ((1, True), (0, False)):
        bench, first = peak_bench()
        end = first + 1023
        bench.write(REG_CTRL, CTRL_ON)
        bench.write(REG_COMMIT, 1)
        bench.run_until(end - offset)
        bench.sample(0, 100, 200)
        bench.tick(5)
        status = bench.read(REG_STATUS)
        expect(bool(status & STATUS_PEAK) == triggered, f"sample {offset} cycles before the window end")


def test_commit_meets_window_end():
    bench = Bench()
    bench.write(REG_WINDOW, 1024)
    first = bench.enable()
    end = first + 1023
    bench.write(domain_register(0, DREG_LEAKAGE), 5)
    bench.write(REG_COMMIT, 1)
    bench.run_until(end - 1)
    expect(bench.write(REG_COMMIT, 1) == (0, 0), "second commit accepted")
    expect(not bench.read(REG_STATUS) & STATUS_PENDING, "second commit had no effect")


def test_disable_edge():
    bench = Bench()
    bench.write(REG_WINDOW, 1024)
    bench.write(domain_register(0, DREG_LEVELS), 100)
    first = bench.enable()
    end = first + 1023
    bench.write(REG_CTRL, 0x2)
    bench.write(REG_COMMIT, 1)
    bench.run_until(end - 6)
    emergency_pulse(bench)
    bench.run_until(end + 200)
    expect(bench.alerts[end + 1] and not bench.alerts[end + 2], "alert in the first disabled cycle only")
    expect(ratio_strobes(bench, end) == [(end + 3, 65536)], "ratio 65536 from the second disabled cycle")
    expect(all(bench.enables[c][0] for c in range(end + 2, end + 20)), "every edge once disabled")
    expect(end + 129 not in bench.windows, "window ending at the disabling commit not published")


def test_register_rules():
    bench = Bench()
    expect(bench.write(LOWEST_BASE, 0) == (0, 1), "LOWEST write refused")
    expect(bench.write(REG_IRQ_MASK, 0x3FF) == (0, 0), "write response reads 0")
    bench.write(REG_COMMIT, 1)
    expect(bench.access(0, REG_COMMIT) == (0, 0), "COMMIT reads 0")
    expect(bench.write(REG_WINDOW, 0, 0x1) == (0, 0), "WINDOW byte 0 only keeps 4096")
    expect(bench.write(REG_WINDOW, 0x300, 0x2) == (0, 1), "WINDOW 768 after the strobes refused")
    expect(bench.write(REG_WINDOW, 0x50000) == (0, 1), "WINDOW field 0 refused whatever the upper bits")
    expect(bench.write(REG_WINDOW, 0xFFFF0400) == (0, 0), "WINDOW 1024 accepted")
    expect(bench.read(REG_WINDOW) == 1024, "upper bits of WINDOW dropped")


def test_reset_rules():
    # The ratio trace copy resets with the ratio, so reset gives no strobe
    bench = Bench()
    bench.write(domain_register(0, DREG_SW_RATIO), 16384)
    first = bench.enable()
    bench.tick(10)
    expect(ratio_strobes(bench, first) == [(first + 3, 16384)], "ratio strobe before reset")
    bench.model.rst_n = 0
    bench.tick()
    bench.model.rst_n = 1
    released = bench.cycle
    bench.tick(10)
    expect(not ratio_strobes(bench, released - 1), "no strobe after reset")
    expect(all(bench.enables[c][0] for c in range(released, bench.cycle)), "gates open after reset")

    # A throttle pin held low through reset counts once after it
    bench = Bench()
    bench.model.throttle_n = 0
    bench.model.rst_n = 0
    bench.tick(3)
    bench.model.rst_n = 1
    released = bench.cycle
    bench.tick(2)
    expect(bench.read(REG_THROTTLE_COUNT) == 0, "not counted two cycles after reset")
    expect(bench.read(REG_THROTTLE_COUNT) == 1, "counted from the third cycle")
    bench.tick(100)
    expect(bench.read(REG_THROTTLE_COUNT) == 1, "counted once")
    expect(bench.read(REG_STATUS) & STATUS_THROTTLE, "STATUS.THROTTLE")


def independent_average(average, source, shift):
    delta = (source << 16) - average
    if delta >= 0:
        return average + -(-delta // (1 << shift))
    return average + delta // (1 << shift)


def test_average():
    cases = [(shift, start, source) for shift in (0, 1, 4, 8, 11)
             for start, source in ((0, 1000), (5000 << 16, 3), (0xFFFFFFFF << 16, 0xFFFFFFFE), (12345, 0))]
    cases += [(15, (1000 << 16) - 100000, 1000), (15, (1000 << 16) + 100000, 1000)]
    for shift, start, source in cases:
        target = source << 16
        average = start
        for _ in range(200000):
            if average == target:
                break
            new = average_step(average, source, shift)
            if new != independent_average(average, source, shift):
                break
            if (average < target < new) or (new < target < average):
                break
            average = new
        expect(average == target, f"K {shift} from {start} converges exactly to {source} << 16")


def test_pi():
    one = 65536 << 16
    expect(pi_step(one, 1000, 0, 64, 0, 1024) == (one, 65536), "integrator holds at the upper clamp")
    expect(pi_step(one, -1000, 0, 64, 4, 1024) == (one - 4000, 65535), "integrates down from the clamp")
    expect(pi_step(1024 << 16, -5000, 0, 10, 0, 1024) == (1024 << 16, 1024), "holds at RATIO_MIN")
    expect(pi_step(30000 << 16, 50000, 100, 1, 0, 1024) == ((30000 << 16) + 50000, 30077), "proportional term")
    expect(pi_step(2000 << 16, -100000, 1000, 1, 0, 1024) == (2000 << 16, 1024),
           "proportional term below the floor stops the integrator")
    expect(pi_step(2000 << 16, -100000, 1000, 1, 0, 0) == (2000 << 16, 1024), "RATIO_MIN 0 acts as 1024")
    expect(pi_step(2000 << 16, -100, 0, 1, 0, 1 << 16 | 5) == (one, 65536), "RATIO_MIN above 65536 acts as 65536")

    # Clamp of the integrator, where a step past either end must turn back at once
    integrator, cap = pi_step(one, 1 << 24, 0, 256, 0, 1024)
    expect((integrator, cap) == (one, 65536), "large positive margin at the top holds")
    expect(pi_step(integrator, -1000, 0, 256, 0, 1024) == (one - 256000, 65532), "negative margin acts at once")
    integrator, cap = pi_step(30000 << 16, 1 << 24, 0, 256, 0, 1024)
    expect((integrator, cap) == (one, 65536), "step past the top is clamped")
    expect(pi_step(integrator, -1000, 0, 256, 0, 1024)[1] == 65532, "and turns back in the next window")
    integrator, cap = pi_step(2000 << 16, -(1 << 24), 0, 256, 0, 1024)
    expect((integrator, cap) == (1024 << 16, 1024), "step past the floor is clamped")
    expect(pi_step(integrator, 1000, 0, 256, 0, 1024) == ((1024 << 16) + 256000, 1027), "positive margin acts at once")
    integrator, cap = pi_step(2000 << 16, -(1 << 24), 0, 256, 0, 4000)
    expect((integrator, cap) == (4000 << 16, 4000), "floor follows RATIO_MIN")

    # Hold at the top with I below its clamp: KP 4, KI 1 and PI_SHIFT 2 give p = m and q = m / 4, so
    # I + p lands at both ends of the ratio step of 65536 and just below it
    below = one - (1 << 22)
    expect(pi_step(below, 1 << 22, 4, 1, 2, 1024) == (below, 65536), "holds with I + p at exactly 2^32")
    expect(pi_step(below, (1 << 22) + 65535, 4, 1, 2, 1024) == (below, 65536), "holds with I + p at 2^32 + 65535")
    expect(pi_step(below, (1 << 22) - 1, 4, 1, 2, 1024) == (below + (1 << 20) - 1, 65536),
           "takes I + q with I + p at 2^32 - 1")
    expect(pi_step(below, -(1 << 22), 4, 1, 2, 1024) == (below - (1 << 20), 65392), "held integrator in the next window")
    expect(pi_step(one - (3 << 20), -(1 << 22), 4, 1, 2, 1024)[1] == 65408, "a moved one gives another cap ratio")

    # I + p needs 49 bits at the extreme product
    expect(pi_step(one, -(1 << 31), -32768, 0, 0, 1024) == (one, 65536), "largest p saturates the ratio high")
    expect(pi_step(one, -(1 << 31), 32767, 0, 0, 1024) == (one, 1024), "largest negative p saturates it low")

    # Cap loop end to end: estimate 3000 against PL1 2000 with K1 0
    bench = Bench()
    bench.write(REG_WINDOW, 1024)
    bench.write(domain_register(0, DREG_LEAKAGE), 3000)
    bench.write(REG_PL1, 2000)
    bench.write(REG_TAU, 0)
    bench.write(REG_PI_GAIN, 1000 << 16)
    bench.write(REG_PI_SHIFT, 0)
    first = bench.enable(CTRL_ON | 0x4 | 0x8)
    end = first + 1023
    bench.run_until(end + 1024 + 200)
    expect(bench.windows.get(end + 129) == (3000, 0, 65520), f"first window {bench.windows.get(end + 129)}")
    expect(bench.windows.get(end + 1024 + 129) == (3000, 0, 65505), "second window cap 65505")
    expect(bench.ratios.get((end + 132, 0)) == 65520, "cap reaches the effective ratio three cycles on")
    expect(bench.read(REG_CAP_RATIO) == 65505, "CAP_RATIO")
    expect(bench.read(REG_AVG1) == 3000, "AVG1")
    expect(bench.read(REG_MARGIN1) == (-1000) & 0xFFFFFFFF, "MARGIN1")
    expect(bench.read(REG_STATUS) & 0x20200 == 0x20200, "CAP_ACTIVE and CAP_LIMITING")


def test_events_at_window_end():
    bench = Bench()
    bench.write(REG_WINDOW, 1024)
    bench.write(WEIGHT_BASE, 1)
    bench.write(WEIGHT_BASE + 4, 256)
    first = bench.enable()
    end = first + 1023
    bench.run_until(end)
    bench.model.event = 0x1
    bench.tick()
    bench.model.event = 0x2
    bench.tick()
    bench.model.event = 0
    bench.run_until(end + 1024 + 200)
    expect(bench.windows.get(end + 129, (None,))[0] == 1, "event in the last cycle counts in the old window")
    expect(bench.windows.get(end + 1024 + 129, (None,))[0] == 256, "event in the first cycle counts in the new one")

    # Ratio 16384 enables every fourth edge, so a held event counts once per four cycles
    bench = Bench()
    bench.write(REG_WINDOW, 1024)
    bench.write(WEIGHT_BASE, 1)
    bench.write(domain_register(0, DREG_SW_RATIO), 16384)
    first = bench.enable()
    bench.tick(100)
    bench.model.event = 0x1
    bench.tick(4)
    bench.model.event = 0
    bench.tick(20)
    bench.model.event = 0x1
    bench.tick(8)
    bench.model.event = 0
    bench.run_until(first + 1023 + 130)
    expect(bench.windows.get(first + 1023 + 129, (None,))[0] == 3, "held events count at enabled edges only")


def test_commit_timing():
    bench = Bench()
    bench.write(REG_WINDOW, 1024)
    first = bench.enable()
    end = first + 1023

    # Commit written in the cycle before the last one moves at this window end
    bench.write(domain_register(0, DREG_LEAKAGE), 7)
    bench.run_until(end - 2)
    bench.write(REG_COMMIT, 1)
    expect(bench.read(REG_STATUS) & STATUS_PENDING, "pending in the last cycle")
    expect(not bench.read(REG_STATUS) & STATUS_PENDING, "pending cleared at the window end")

    # Commit written in the last cycle waits one window
    second = end + 1024
    bench.write(domain_register(0, DREG_LEAKAGE), 9)
    bench.run_until(second - 1)
    bench.write(REG_COMMIT, 1)
    expect(bench.read(REG_STATUS) & STATUS_PENDING, "pending after a commit in the last cycle")
    refused = bench.write(domain_register(0, DREG_LEAKAGE), 11)
    expect(refused == (0, 1), "shadow write refused while pending")
    bench.run_until(second + 2 * 1024 + 200)
    estimates = [bench.windows.get(cycle + 129, (None,))[0] for cycle in (end, second, second + 1024)]
    expect(estimates == [7, 7, 9], f"leakage by window {estimates}")


def test_lowest():
    bench = Bench()
    sensor = LOWEST_BASE
    expect(bench.read(sensor) == 255, "first read after reset, before any code")
    bench.tick(5)
    t = bench.cycle
    bench.model.sensor_code[0] = 100
    bench.tick()
    bench.model.sensor_code[0] = 200
    expect(bench.cycle == t + 1 and bench.read(sensor) == 200, "code of cycle t not in a read at t + 1")
    bench.tick()
    expect(bench.read(sensor) == 100, "code registered in the read cycle kept for the next read")
    expect(bench.read(sensor) == 200, "cleared by the read")

    bench.tick(3)
    t = bench.cycle
    bench.model.sensor_code[0] = 90
    bench.tick()
    bench.model.sensor_code[0] = 200
    bench.tick()
    expect(bench.read(sensor) == 90, "code of cycle t seen by a read at t + 2")
    bench.tick()
    expect(bench.read(sensor) == 200, "and not kept after it")


def test_pair_capture():
    bench = Bench()
    bench.write(REG_WINDOW, 1024)
    bench.write(domain_register(0, DREG_LEAKAGE), 0xFFFFFFFF)
    first = bench.enable()
    publish1 = first + 1023 + 129
    publish2 = publish1 + 1024
    bench.run_until(publish1 + 10)
    expect(bench.read(REG_ENERGY_EST_LO) == 0xFFFFFFFF, "low word after one window")
    bench.run_until(publish2 + 10)
    expect(bench.read(REG_ENERGY_EST_HI) == 0, "high word captured before the second window")
    expect(bench.read(REG_ENERGY_EST_LO) == 0xFFFFFFFE, "low word after two windows")
    expect(bench.read(REG_ENERGY_EST_HI) == 1, "high word after two windows")

    # Low read in the publish cycle takes the words before the publish
    bench.run_until(publish2 + 1024 - 1)
    expect(bench.read(REG_ENERGY_EST_LO) == 0xFFFFFFFE, "low read in the publish cycle")
    expect(bench.read(REG_ENERGY_EST_HI) == 1, "matching high word")
    expect(bench.read(REG_ENERGY_EST_LO) == 0xFFFFFFFD, "next low word")
    expect(bench.read(REG_ENERGY_EST_HI) == 2, "next high word")

    # Edge counter pair across a carry
    bench.model.edges[0] = (1 << 32) - 2
    low = bench.read(domain_register(0, DREG_EDGES_LO))
    high = bench.read(domain_register(0, DREG_EDGES_HI))
    expect((high, low) == (0, 0xFFFFFFFE), f"edge pair before the carry {high:x} {low:x}")
    low = bench.read(domain_register(0, DREG_EDGES_LO))
    high = bench.read(domain_register(0, DREG_EDGES_HI))
    expect((high, low) == (1, 2), f"edge pair after the carry {high:x} {low:x}")


def main():
    tests = [test_skip_example, test_floor, test_edge_spacing, test_ramp, test_ramp_after_entry, test_skip_cost,
             test_restart_after_disable, test_lost_ceiling_enabled_only, test_telemetry_while_disabled,
             test_measured_energy, test_saturation, test_average, test_pi, test_cap_off, test_window_value,
             test_peak_edges, test_events_at_window_end, test_commit_timing, test_commit_meets_window_end,
             test_disable_edge, test_lowest, test_pair_capture, test_register_rules, test_reset_rules]
    for test in tests:
        test()
    print(f"{RESULTS['passed']} passed, {RESULTS['failed']} failed")
    return 0 if RESULTS["failed"] == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
