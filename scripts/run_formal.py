#!/usr/bin/env python3
"""Run the SymbiYosys jobs in parallel and fail on anything but PASS."""

import argparse
import concurrent.futures
import re
import subprocess
import sys
import time
from pathlib import Path


def sections(job_path):
    """Section name to its lines, for the few options we report."""
    result = {}
    name = None
    for line in job_path.read_text().splitlines():
        match = re.match(r"^\[(\w+)\]", line)
        if match:
            name = match.group(1)
            result[name] = []
        elif name and line.strip() and not line.startswith("#"):
            result[name].append(line.strip())
    return result


def task_options(job_path, task):
    """Mode and depth of one task, with the task prefixes of the options section resolved."""
    options = {}
    for line in sections(job_path).get("options", []):
        match = re.match(r"^(?:([\w ]+):\s*)?(\w+)\s+(\S+)$", line)
        if not match:
            continue
        tags, key, value = match.groups()
        if tags and task not in tags.split():
            continue
        options[key] = value
    return options


def units(job_paths):
    """One unit per task, so a job with a bounded and an unbounded task runs both at once."""
    result = []
    for job_path in job_paths:
        tasks = sections(job_path).get("tasks", []) if job_path.exists() else []
        names = [line.split()[0] for line in tasks] or [""]
        result += [(job_path, task) for task in names]
    return result


def run_unit(job_path, task, out, timeout):
    label = job_path.stem + (f"_{task}" if task else "")
    if not job_path.exists():
        return label, "MISSING", 0.0, ""
    # Every task gets its own folder with -d. With --prefix the tasks of one file share a status
    # database, and running them at once ends in disk I/O errors.
    command = ["sby", "-f", "-d", str(out / label), str(job_path)] + ([task] if task else [])
    start = time.monotonic()
    try:
        result = subprocess.run(command, cwd=job_path.parent, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return label, "TIMEOUT", time.monotonic() - start, ""
    elapsed = time.monotonic() - start
    text = result.stdout + result.stderr
    (out / f"{label}.log").write_text(text)
    done = re.findall(r"DONE \((\w+), rc=\d+\)", text)
    status = done[-1] if done else "ERROR"
    if status == "PASS" and result.returncode != 0:
        status = "ERROR"
    return label, status, elapsed, text


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/formal")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("jobs_files", nargs="+", metavar="job")
    args = parser.parse_args()
    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)

    # Longest jobs first, from the last run's times where there are any
    todo = units([Path(job).resolve() for job in args.jobs_files])
    times_file = out / "times.txt"
    last = {}
    if times_file.exists():
        for line in times_file.read_text().splitlines():
            name, seconds = line.split()
            last[name] = float(seconds)
    todo.sort(key=lambda unit: -last.get(unit[0].stem + (f"_{unit[1]}" if unit[1] else ""), 1e9))

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_unit, job, task, out, args.timeout) for job, task in todo]
        for future in concurrent.futures.as_completed(futures):
            label, status, elapsed, text = future.result()
            results.append((label, status, elapsed))
            print(f"{label:36} {status:8} {elapsed:7.1f} s", flush=True)
            if status != "PASS":
                for line in [line for line in text.splitlines() if "Assert failed" in line or "ERROR" in line][:8]:
                    print("    " + line.split("] ", 1)[-1])
    times_file.write_text("".join(f"{label} {elapsed:.1f}\n" for label, _, elapsed in results))

    # Depth of every bounded task
    for job, task in todo:
        options = task_options(job, task) if job.exists() else {}
        label = job.stem + (f"_{task}" if task else "")
        mode = options.get("mode", "?")
        if mode == "bmc":
            print(f"{label}: bounded, depth {options.get('depth', '20')} cycles")
        elif mode == "prove" and "depth" in options:
            print(f"{label}: unbounded, k-induction of depth {options['depth']}")
        elif mode == "cover":
            print(f"{label}: cover, depth {options.get('depth', '20')} cycles")

    passed = sum(1 for _, status, _ in results if status == "PASS")
    print(f"{passed} passed, {len(results) - passed} failed")
    return 0 if passed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
