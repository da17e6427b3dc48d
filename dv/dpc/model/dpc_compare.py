#!/usr/bin/env python3
"""Check a DPC trace against the reference model."""

import argparse
import os
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from dpc_model import DpcModel

INPUT_FIELDS = {"reset": 2, "sensor": 4, "event": 2, "telem": 4, "throttle": 2, "apb": 5}
OUTPUT_FIELDS = {"enable": 3, "ratio": 3, "window": 4, "irq": 2, "alert": 2, "resp": 3}


class TraceError(Exception):
    pass


class Trace:
    """Records of one trace file, grouped by cycle."""

    def __init__(self):
        self.build = None
        self.first = None
        self.end = None
        self.inputs = {}
        self.outputs = {"enable": [], "ratio": [], "window": [], "irq": [], "alert": [], "resp": []}


def number(text, base=10, low=0, high=None):
    value = int(text, base)
    if value < low or (high is not None and value > high):
        raise ValueError(f"{text} out of range")
    return value


def parse(lines):
    trace = Trace()
    errors = []
    for line_number, line in enumerate(lines, 1):
        text = line.rstrip("\n")
        if not text.strip():
            continue
        fields = text.split(" ")
        try:
            if trace.build is None:
                if fields[0] != "build" or len(fields) != 5:
                    raise ValueError("the first line must be the build header")
                trace.build = tuple(number(f, low=1) for f in fields[1:])
                nd, spd, ne, nr = trace.build
                ns = nd * spd
                continue
            if trace.end is not None:
                raise ValueError("record after end")
            kind = fields[0]
            if kind == "end":
                if len(fields) != 2:
                    raise ValueError("bad end record")
                trace.end = number(fields[1])
                continue
            expected = INPUT_FIELDS.get(kind) or OUTPUT_FIELDS.get(kind)
            if expected is None or len(fields) != expected + 1:
                raise ValueError("unknown record or wrong field count")
            cycle = number(fields[1])
            if trace.first is None or cycle < trace.first:
                trace.first = cycle
            values = fields[2:]
            if kind in INPUT_FIELDS:
                if kind == "reset":
                    record = ("reset", number(values[0], high=1))
                elif kind == "sensor":
                    record = ("sensor", number(values[0], high=ns - 1), number(values[1], high=1),
                              number(values[2], high=255))
                elif kind == "event":
                    record = ("event", number(values[0], 16, high=(1 << (nd * ne)) - 1))
                elif kind == "telem":
                    record = ("telem", number(values[0], high=3), number(values[1], high=4095),
                              number(values[2], high=4095))
                elif kind == "throttle":
                    record = ("throttle", number(values[0], high=1))
                else:
                    record = ("apb", number(values[0], high=1), number(values[1], 16, high=0xFFF),
                              number(values[2], 16, high=0xFFFFFFFF), number(values[3], high=15))
                trace.inputs.setdefault(cycle, []).append(record)
            else:
                if kind == "enable" or kind == "ratio":
                    record = (cycle, number(values[0], high=nd - 1), number(values[1], high=0x1FFFF))
                elif kind == "window":
                    record = (cycle, (number(values[0], high=0xFFFFFFFF), number(values[1], high=0xFFFFFFFF),
                                      number(values[2], high=0x1FFFF)))
                elif kind == "resp":
                    record = (cycle, (number(values[0], 16, high=0xFFFFFFFF), number(values[1], high=1)))
                else:
                    record = (cycle, number(values[0], high=1))
                trace.outputs[kind].append(record)
        except (ValueError, IndexError) as error:
            errors.append(f"line {line_number}: cannot parse '{text}' ({error})")
    if trace.build is None:
        errors.append("empty trace or no build header")
    elif trace.end is None:
        errors.append("no end record")
    elif trace.first is None:
        errors.append("no records before end")
    return trace, errors


def predict(trace):
    """Outputs of the model from the first cycle after the first reset edge to the end."""
    nd, spd, ne, nr = trace.build
    model = DpcModel(nd, spd, ne, nr)
    inputs = trace.inputs
    first = trace.first
    given = {record[0] if record[0] != "sensor" else ("sensor", record[1]) for record in inputs.get(first, [])}
    missing = [name for name in ("reset", "event", "throttle") if name not in given]
    missing += [f"sensor {s}" for s in range(nd * spd) if ("sensor", s) not in given]
    if missing:
        raise TraceError(f"inputs missing in the first cycle {first}: {', '.join(missing)}")
    start = None
    for cycle in sorted(inputs):
        if any(record[0] == "reset" and record[1] == 0 for record in inputs[cycle]):
            start = cycle + 1
            break
    if start is None or start > trace.end:
        raise TraceError("no reset edge in the trace")

    enables = {d: {} for d in range(nd)}
    ratios = {d: {} for d in range(nd)}
    outputs = {"window": {}, "irq": {}, "alert": {}, "resp": {}}
    enable_last = [None] * nd
    irq_last = None
    alert_last = None
    window_out = outputs["window"]
    resp_out = outputs["resp"]
    irq_out = outputs["irq"]
    alert_out = outputs["alert"]
    sensor_valid = model.sensor_valid
    sensor_code = model.sensor_code
    domains = range(nd)
    for cycle in range(first, trace.end + 1):
        changes = inputs.get(cycle)
        model.telem = None
        model.apb = None
        if changes is not None:
            for record in changes:
                kind = record[0]
                if kind == "sensor":
                    sensor_valid[record[1]] = record[2]
                    sensor_code[record[1]] = record[3]
                elif kind == "event":
                    model.event = record[1]
                elif kind == "reset":
                    model.rst_n = record[1]
                elif kind == "throttle":
                    model.throttle_n = record[1]
                elif kind == "telem":
                    model.telem = record[1:]
                else:
                    model.apb = record[1:]
        if cycle >= start:
            enable = model.enable
            for d in domains:
                if enable[d] != enable_last[d]:
                    enables[d][cycle] = enable[d]
                    enable_last[d] = enable[d]
                if model.trace_valid[d]:
                    ratios[d][cycle] = model.trace_ratio[d]
            if model.irq != irq_last:
                irq_out[cycle] = irq_last = model.irq
            alert = model.alert
            if alert != alert_last:
                alert_out[cycle] = alert_last = alert
            if model.trace_window is not None:
                window_out[cycle] = model.trace_window
            if model.response is not None:
                resp_out[cycle] = model.response
        model.step()
    for d in domains:
        outputs[("enable", d)] = enables[d]
        outputs[("ratio", d)] = ratios[d]
    return outputs, start


def level_changes(records, start, end):
    """A level's value at start and its changes after it, dropping records that repeat the value."""
    value = None
    changes = {}
    for cycle, level in sorted(records, key=lambda record: record[0]):
        if cycle > end:
            break
        if cycle <= start:
            value = level
            changes = {start: level}
        elif level != value:
            changes[cycle] = value = level
    return changes


def observed(trace, start):
    nd = trace.build[0]
    seen = {"window": {}, "resp": {}}
    for kind in ("irq", "alert"):
        seen[kind] = level_changes(trace.outputs[kind], start, trace.end)
    for d in range(nd):
        seen[("enable", d)] = level_changes([(c, v) for c, dom, v in trace.outputs["enable"] if dom == d],
                                            start, trace.end)
        seen[("ratio", d)] = {c: v for c, dom, v in trace.outputs["ratio"] if dom == d and c >= start}
    for kind in ("window", "resp"):
        seen[kind] = {c: v for c, v in trace.outputs[kind] if c >= start}
    return seen


def show(kind, value):
    if value is None:
        return "nothing"
    if kind == "resp":
        return f"rdata {value[0]:08x} slverr {value[1]}"
    if kind == "window":
        return f"est {value[0]} meas {value[1]} cap {value[2]}"
    return str(value)


def compare(expected, seen):
    passed = 0
    mismatches = []
    for channel in expected:
        kind = channel[0] if isinstance(channel, tuple) else channel
        name = f"{kind} {channel[1]}" if isinstance(channel, tuple) else channel
        model_side = expected[channel]
        trace_side = seen.get(channel, {})
        for cycle in model_side.keys() | trace_side.keys():
            want = model_side.get(cycle)
            got = trace_side.get(cycle)
            if want == got:
                passed += 1
            else:
                mismatches.append((cycle, name, show(kind, want), show(kind, got)))
    mismatches.sort()
    return passed, mismatches


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("trace")
    parser.add_argument("--limit", type=int, default=20, help="mismatches printed at most")
    args = parser.parse_args()

    try:
        with open(args.trace) as handle:
            lines = handle.readlines()
    except OSError as error:
        print(f"cannot read {args.trace}: {error}")
        print("0 passed, 1 failed")
        return 1

    trace, errors = parse(lines)
    if errors:
        for error in errors[: args.limit]:
            print(error)
        print(f"0 passed, {len(errors)} failed")
        return 1
    try:
        expected, start = predict(trace)
    except TraceError as error:
        print(error)
        print("0 passed, 1 failed")
        return 1

    passed, mismatches = compare(expected, observed(trace, start))
    for cycle, name, want, got in mismatches[: args.limit]:
        print(f"cycle {cycle} {name}: expected {want}, seen {got}")
    failed = len(mismatches)
    if passed == 0 and failed == 0:
        print("no output records to compare")
        failed = 1
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
