#!/usr/bin/env python3
"""Run every SymbiYosys job and fail on anything but PASS."""

import argparse
import subprocess
import sys
from pathlib import Path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/formal")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("jobs", nargs="+")
    args = parser.parse_args()
    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    passed = failed = 0
    for job in args.jobs:
        job_path = Path(job).resolve()
        if not job_path.exists():
            print(f"{job}: missing")
            failed += 1
            continue
        work = out / job_path.stem
        try:
            result = subprocess.run(
                ["sby", "-f", "--prefix", str(work), str(job_path)],
                cwd=job_path.parent,
                capture_output=True,
                text=True,
                timeout=args.timeout,
            )
            lines = (result.stdout + result.stderr).splitlines()
            done = [line.split("DONE (", 1)[1].split(",", 1)[0] for line in lines if "DONE (" in line]
            status = "PASS" if done and all(item == "PASS" for item in done) else ",".join(done) or "ERROR"
        except subprocess.TimeoutExpired:
            status = "TIMEOUT"
        good = status == "PASS" and result.returncode == 0
        print(f"{job_path.stem:32} {status}")
        passed += good
        failed += not good
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
