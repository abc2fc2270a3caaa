#!/usr/bin/env python3
"""Run the SymbiYosys proofs in formal/ and summarize every task."""

import argparse
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "formal"


def tasks_of(job):
    """Task names of a .sby file, in file order."""
    names = []
    in_tasks = False
    for text in job.read_text().splitlines():
        text = text.split("#", 1)[0].strip()
        if text.startswith("["):
            in_tasks = (text == "[tasks]")
        elif in_tasks and text:
            names.append(text.split()[0].rstrip(":"))
    return names


def run_job(job, timeout):
    """One .sby file, every task; returns (task, status, seconds) rows."""
    name = job.stem
    log_path = BUILD / f"{name}.log"
    start = time.monotonic()
    command = ["sby", "-f", "--prefix", str(BUILD / name), str(job.relative_to(ROOT))]
    try:
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True,
                                timeout=timeout)
        output = result.stdout + result.stderr
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace") + "\nTIMEOUT\n"
    log_path.write_text(output)
    seconds = time.monotonic() - start

    rows = []
    for task in tasks_of(job):
        found = re.findall(rf"\[{re.escape(str(BUILD / name))}_{task}\] DONE \((\w+), rc=\d+\)",
                           output)
        clock = re.findall(rf"\[{re.escape(str(BUILD / name))}_{task}\] summary: Elapsed clock "
                           rf"time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)", output)
        status = found[-1] if found else "NO RESULT"
        rows.append((f"{name}/{task}", status, float(clock[-1]) if clock else seconds))
    if not rows:
        rows.append((name, "NO TASKS", seconds))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("names", nargs="*", help="proofs to run, by .sby name (default: all)")
    parser.add_argument("-j", "--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per .sby file")
    args = parser.parse_args()

    jobs = sorted((ROOT / "formal").glob("*.sby"))
    if args.names:
        missing = set(args.names) - {j.stem for j in jobs}
        for name in sorted(missing):
            print(f"ERROR no formal/{name}.sby")
        if missing:
            return 1
        jobs = [j for j in jobs if j.stem in args.names]
    if not jobs:
        print("ERROR no proof found")
        return 1
    BUILD.mkdir(parents=True, exist_ok=True)

    rows = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for job_rows in pool.map(lambda job: run_job(job, args.timeout), jobs):
            for task, status, seconds in job_rows:
                print(f"{'PASS' if status == 'PASS' else 'FAIL'} {task:<28} {seconds:7.0f} s  "
                      f"{status}", flush=True)
                rows.append(status)

    passed = sum(status == "PASS" for status in rows)
    print(f"{passed} passed, {len(rows) - passed} failed")
    return 0 if passed == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
