#!/usr/bin/env python3
"""Run the SymbiYosys proofs in formal/ and summarize every task."""

import argparse
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "formal"

# Tasks start longest first, by their time on a shared machine, so that the
# long proofs do not wait behind short ones. A task missing here starts last.
LONGEST_FIRST = [
    "iter_ctl_syndrome/layered_cover", "regs_jobq_order/prove", "regs_jobq_order/dispatch", "iter_ctl_syndrome/cover",
    "dma_bursts/cover", "lane_tbl_banks/cover", "regs_jobq_order/cover",
    "iter_ctl_syndrome/prove", "dma_bursts/prove", "dma_bursts/reset", "lane_tbl_banks/prove",
]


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


def start_jobserver(jobs):
    """A make job server with one token per core. Every SymbiYosys run holds
    one token from its start, and takes more for the engines it runs beside
    its first one (the base case and the induction step of a proof)."""
    fifo = BUILD / "jobserver.fifo"
    fifo.unlink(missing_ok=True)
    os.mkfifo(fifo)
    descriptor = os.open(fifo, os.O_RDWR)
    os.write(descriptor, b"+" * jobs)
    environment = {k: v for k, v in os.environ.items() if k not in ("MFLAGS", "MAKELEVEL")}
    environment["MAKEFLAGS"] = f" -j{jobs} --jobserver-auth=fifo:{fifo}"
    return descriptor, environment


def run_task(job, task, timeout, jobserver):
    """One task of a .sby file; returns (job/task, status, seconds)."""
    descriptor, environment = jobserver
    name = job.stem
    log_path = BUILD / f"{name}_{task}.log"
    token = os.read(descriptor, 1)
    start = time.monotonic()
    # each task in a folder of its own, status database included, because the
    # tasks of one file run in separate processes
    command = ["sby", "-f", "-d", str(BUILD / f"{name}_{task}"), str(job.relative_to(ROOT)), task]
    try:
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True,
                                timeout=timeout, env=environment)
        output = result.stdout + result.stderr
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace") + "\nTIMEOUT\n"
    finally:
        os.write(descriptor, token)
    log_path.write_text(output)
    seconds = time.monotonic() - start

    prefix = re.escape(f"[{BUILD / name}_{task}]")
    found = re.findall(rf"{prefix} DONE \((\w+), rc=\d+\)", output)
    clock = re.findall(rf"{prefix} summary: Elapsed clock time \[H:MM:SS \(secs\)\]: \S+ "
                       rf"\((\d+)\)", output)
    status = found[-1] if found else "NO RESULT"
    return f"{name}/{task}", status, float(clock[-1]) if clock else seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("names", nargs="*", help="proofs to run, by .sby name (default: all)")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2,
                        help="solver processes at once")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per task")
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

    tasks = [(job, task) for job in jobs for task in tasks_of(job)]
    rows = [(job.stem, "NO TASKS", 0.0) for job in jobs if not tasks_of(job)]
    order = {name: index for index, name in enumerate(LONGEST_FIRST)}
    tasks.sort(key=lambda pair: order.get(f"{pair[0].stem}/{pair[1]}", len(order)))
    jobserver = start_jobserver(max(1, args.jobs))
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_task, job, task, args.timeout, jobserver)
                   for job, task in tasks]
        for future in as_completed(futures):
            rows.append(future.result())
            task, status, seconds = rows[-1]
            print(f"{'PASS' if status == 'PASS' else 'FAIL'} {task:<28} {seconds:7.0f} s  "
                  f"{status}", flush=True)
    rows = [status for _, status, _ in rows]

    passed = sum(status == "PASS" for status in rows)
    print(f"{passed} passed, {len(rows) - passed} failed")
    return 0 if passed == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
