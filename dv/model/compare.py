#!/usr/bin/env python3
"""Check a top-level trace against the reference model."""

import argparse
import sys

sys.dont_write_bytecode = True

from nvr_model import TraceModel, latency_summary


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("trace")
    parser.add_argument("--rails", type=int, default=2)
    parser.add_argument("--phases", type=int, default=12)
    parser.add_argument("--notes", action="store_true", help="print the cases the model could not decide")
    parser.add_argument("--limit", type=int, default=50, help="mismatches printed at most")
    args = parser.parse_args()

    try:
        with open(args.trace) as handle:
            lines = handle.readlines()
    except OSError as error:
        print(f"cannot read {args.trace}: {error}")
        print("0 passed, 1 failed")
        return 1

    model = TraceModel(args.rails, args.phases)
    check = model.replay(lines)
    if not lines:
        check.ok(False, "empty trace")

    for message in check.messages[:args.limit]:
        print(f"MISMATCH {message}")
    if len(check.messages) > args.limit:
        print(f"... {len(check.messages) - args.limit} more mismatches")
    for line in latency_summary(model):
        print(line)
    if args.notes:
        for message in check.notes:
            print(f"NOTE {message}")
    print(f"{check.passed} passed, {check.failed} failed")
    return 1 if check.failed else 0


if __name__ == "__main__":
    sys.exit(main())
